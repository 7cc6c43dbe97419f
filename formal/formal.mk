# Formal proofs at four groups with SymbiYosys

FORMAL_DIR = $(abspath $(BUILD)/formal)
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 900

# Longest first, so that two jobs finish close together
FORMAL_PROOFS := \
	sched.launch_bound \
	sched.snapshot_bound \
	conflate.pick_dirty \
	conflate.one_pick \
	conflate.axis_stable \
	sched.pending_kept \
	sched.pending_exact \
	sched.grant_spacing \
	sched.no_loading_grant

FORMAL_RESULTS = $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))

.PHONY: formal formal-proofs

# Every proof runs even when one fails, then the summary decides
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	-@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) formal-proofs
	@for proof in $(FORMAL_PROOFS); do \
	  cat $(FORMAL_DIR)/$$proof.result 2>/dev/null || echo "$$proof: ERROR (no result)"; \
	done
	@for proof in $(FORMAL_PROOFS); do \
	  grep -q ": PASS" $(FORMAL_DIR)/$$proof.result 2>/dev/null || exit 1; \
	done

formal-proofs: $(FORMAL_RESULTS)

# Every proof is unbounded (abc pdr). A timeout, an error or an unknown
# status is reported as it is and fails.
$(FORMAL_DIR)/%.result: $(wildcard formal/*.sby formal/*.sv formal/*.v) rtl/adm_sched.v \
  rtl/adm_sched_calendar.v rtl/adm_sched_launcher.v rtl/adm_conflate.v
	@unit=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	work=$(FORMAL_DIR)/$${unit}_$$task; start=$$(date +%s); \
	(cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$unit.sby $$task) \
	  > $(FORMAL_DIR)/$*.log 2>&1; code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(cut -d' ' -f1 $$work/status 2>/dev/null); \
	if [ $$code -eq 124 ]; then status=TIMEOUT; fi; \
	if [ "$$status" = PASS ]; then result="PASS, proved unbounded"; else result=$${status:-ERROR}; fi; \
	echo "$*: $$result ($${seconds} s)" > $@; \
	test "$$status" = PASS
