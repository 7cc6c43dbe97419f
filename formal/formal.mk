# Formal proofs at four groups with SymbiYosys

FORMAL_DIR = $(abspath $(BUILD)/formal)
FORMAL_JOBS ?= 4

# A wall-clock guard only. Under make ci the proofs share every core with the
# simulations of all three blocks, and sched.snapshot_bound_equal ran past
# 900 s there once and past 1,800 s once the builder's tests joined.
FORMAL_TIMEOUT ?= 3600

# Longest first by their measured times, so that the last proofs end close
# together. Past four jobs the longest proof alone sets the time.
FORMAL_PROOFS := \
	sched.launch_bound_equal \
	sched.walk_fixed \
	sched.snapshot_bound_equal \
	sched.build_sweep_high \
	sched.build_sweep_low \
	sched.walk_slots_bounded \
	conflate.pick_dirty \
	conflate.one_pick \
	conflate.axis_stable \
	sched.walk_cover \
	sched.pending_kept \
	sched.pending_exact \
	sched.grant_spacing \
	sched.no_loading_grant \
	sched.switch_ready \
	sched.build_start

FORMAL_RESULTS = $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
FORMAL_SOURCES = $(wildcard formal/*.sby formal/*.sv formal/*.v) rtl/adm_defs.vh rtl/adm_arrival.vh \
  rtl/adm_sched.v rtl/adm_sched_calendar.v rtl/adm_sched_launcher.v rtl/adm_conflate.v

.PHONY: formal formal-proofs

# Under make -j the proofs take their slots from make's jobserver, shared
# with the other targets of that call, and FORMAL_JOBS applies otherwise
FORMAL_PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(FORMAL_JOBS))

# Every proof runs even when one fails, then the summary decides
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	-@$(MAKE) --no-print-directory -k $(FORMAL_PARALLEL) formal-proofs
	@for proof in $(FORMAL_PROOFS); do \
	  cat $(FORMAL_DIR)/$$proof.result 2>/dev/null || echo "$$proof: ERROR (no result)"; \
	done
	@for proof in $(FORMAL_PROOFS); do \
	  grep -q ": PASS" $(FORMAL_DIR)/$$proof.result 2>/dev/null || exit 1; \
	done

formal-proofs: $(FORMAL_RESULTS)

# Every sby proof is unbounded (abc pdr, or k-induction) except those in
# FORMAL_BOUNDED, whose result line gives the depth from the proof script,
# and the cover runs, which pass only when every cover is reached. A timeout,
# an error or an unknown status is reported as it is and fails.
FORMAL_BOUNDED := sched.walk_slots_bounded
FORMAL_COVERS := sched.walk_cover

$(FORMAL_DIR)/%.result: $(FORMAL_SOURCES)
	@unit=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	work=$(FORMAL_DIR)/$${unit}_$$task; start=$$(date +%s); \
	(cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$unit.sby $$task) \
	  > $(FORMAL_DIR)/$*.log 2>&1; code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$work/status 2>/dev/null); \
	if [ $$code -eq 124 ]; then status=TIMEOUT; fi; \
	depth=$$(sed -n "s/^$$task: depth //p" formal/$$unit.sby); \
	if [ -n "$(filter $*,$(FORMAL_BOUNDED))" ] && [ -z "$$depth" ]; then status=ERROR; fi; \
	if [ "$$status" != PASS ]; then result=$${status:-ERROR}; \
	elif [ -n "$(filter $*,$(FORMAL_BOUNDED))" ]; then result="PASS, bounded to depth $$depth"; \
	elif [ -n "$(filter $*,$(FORMAL_COVERS))" ]; then result="PASS, every cover reached"; \
	else result="PASS, proved unbounded"; fi; \
	echo "$*: $$result ($${seconds} s)" > $@; \
	test "$$status" = PASS

# The builder against every weight vector, in two halves of 2048 vectors.
# The harness fails unless its half is done within SWEEP_CYCLES.
SWEEP_CYCLES = 160000
sweep_first = $(if $(filter high,$1),2048,0)
sweep_last = $(if $(filter high,$1),4096,2048)

$(FORMAL_DIR)/sched.build_sweep_%.result: $(FORMAL_SOURCES)
	@start=$$(date +%s); \
	(cd formal && timeout $(FORMAL_TIMEOUT) yosys -q -p "\
	  read_slang -I ../rtl ../rtl/adm_sched_calendar.v adm_sched_build_sweep.sv \
	    --top adm_sched_build_sweep -G FIRST=$(call sweep_first,$*) \
	    -G LAST=$(call sweep_last,$*) -G SWEEP_CYCLES=$(SWEEP_CYCLES); \
	  prep -top adm_sched_build_sweep; flatten; chformal -lower; \
	  sim -clock clk -n $$(( $(SWEEP_CYCLES) + 10 )) -assert -q") \
	  > $(FORMAL_DIR)/sched.build_sweep_$*.log 2>&1; code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 0 ]; then result="PASS, every vector of the half"; \
	elif [ $$code -eq 124 ]; then result=TIMEOUT; else result=FAIL; fi; \
	echo "sched.build_sweep_$*: $$result ($${seconds} s)" > $@; \
	test $$code -eq 0

# The risk gate at two groups and four slots, on its own target. Each proof
# is unbounded unless it is listed in FORMAL_BOUNDED.
RISK_FORMAL_PROOFS := \
	risk.limit \
	risk.reservations \
	risk.leg_forwarding \
	risk.reservations_one_group \
	risk.reservation_step \
	risk.stages \
	risk.stages_one_group \
	risk.slot_forwarding \
	risk.fifo_order \
	risk.ownership \
	risk.credits \
	risk.delivery
RISK_FORMAL_RESULTS = $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(RISK_FORMAL_PROOFS)))
FORMAL_BOUNDED += risk.reservations risk.limit

# Two of the gate's proofs take about five minutes each, so they run four
# at a time, or in the job slots of the make call that runs them, as for the
# engine's proofs
RISK_FORMAL_JOBS ?= 4
RISK_FORMAL_PARALLEL = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j $(RISK_FORMAL_JOBS))

$(RISK_FORMAL_RESULTS): $(shell grep -v "^+" rtl/adm_risk.f 2>/dev/null) rtl/adm_risk_defs.vh

.PHONY: formal-risk formal-risk-proofs

formal-risk:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(RISK_FORMAL_RESULTS)
	-@$(MAKE) --no-print-directory -k $(RISK_FORMAL_PARALLEL) formal-risk-proofs
	@for proof in $(RISK_FORMAL_PROOFS); do \
	  cat $(FORMAL_DIR)/$$proof.result 2>/dev/null || echo "$$proof: ERROR (no result)"; \
	done
	@for proof in $(RISK_FORMAL_PROOFS); do \
	  grep -q ": PASS" $(FORMAL_DIR)/$$proof.result 2>/dev/null || exit 1; \
	done

formal-risk-proofs: $(RISK_FORMAL_RESULTS)
