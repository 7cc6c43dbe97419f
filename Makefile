# Adamite-IPE build, lint, test and sign-off

include tools/tools.mk

PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
GROUPS ?= 16
TOP := adm_top

RTL_F := rtl/adm.f
CHECKERS_F := rtl/checkers/checkers.f
MACRO_DEFINE := ADM_ASAP7_MACROS
MACRO_MODEL := rtl/macros/fakeregfile_128x64.v
LINT_WAIVERS := lint/waivers.vlt
MUTANT_TABLE ?= dv/mutants/mutants.tsv

UNITS := adm_ingress adm_store adm_sched adm_net_outright adm_net_spread \
	adm_qual adm_conflate adm_csr

.PHONY: lint-risk elab-risk test-risk mutants-risk
.PHONY: ci lint lint-verilator lint-verilator-macros lint-slang lint-slang-macros \
	lint-checkers elab test test-verilator mutants synth tools-check clean

# One make call runs every check of both blocks and shares JOBS slots among
# them through make's jobserver, so that the proofs, which use few cores,
# overlap the simulations. The mutants of a block follow its tests and take
# their outcomes of whole modules for the unmutated runs of the same jobs.
# Steps start in this order, the longest chains first, and each prints its
# wall and CPU time.
CI_STEPS := ci-formal ci-formal-risk ci-tests ci-tests-risk ci-tests-book ci-coverage ci-coverage-risk \
	ci-lint ci-lint-risk ci-lint-book ci-elab ci-elab-risk ci-elab-book

# The test runners find make's job slots through its named pipe, which make
# 4.4 brought. An older make runs the steps one after another, each on every
# core as before.
CI_JOBS := $(if $(filter 3.% 4.0% 4.1% 4.2% 4.3%,$(MAKE_VERSION)),1,$(JOBS))

ci:
	@mkdir -p $(BUILD)
	$(MAKE) --no-print-directory -k -j $(CI_JOBS) --output-sync=target $(CI_STEPS)

# A target in a shell of its own, whose times then count that target alone
define ci_step
sh -c 'start=$$(date +%s); $(MAKE) --no-print-directory $(1) $(2); status=$$?; \
  times > $(BUILD)/ci-$(1).times; \
  echo "ci: $(1) took $$(($$(date +%s) - start)) s, CPU $$(tail -1 $(BUILD)/ci-$(1).times) (user, system), exit $$status"; \
  exit $$status'
endef

.PHONY: $(CI_STEPS)
$(filter-out ci-tests ci-tests-risk ci-tests-book,$(CI_STEPS)): ci-%:
	@$(call ci_step,$*)

# The tests, then the mutants, whatever the tests gave
ci-tests:
	@status=0; \
	$(call ci_step,test) || status=1; \
	$(call ci_step,mutants,MUTANT_REUSE=$(BUILD)/test) || status=1; \
	exit $$status

ci-tests-risk:
	@status=0; \
	$(call ci_step,test-risk) || status=1; \
	$(call ci_step,mutants-risk,MUTANT_REUSE=$(BUILD)/test-risk) || status=1; \
	exit $$status

ci-tests-book:
	@status=0; \
	$(call ci_step,test-book-units) || status=1; \
	$(call ci_step,test-book) || status=1; \
	$(call ci_step,mutants-book,MUTANT_REUSE=$(BUILD)/test-book) || status=1; \
	exit $$status

# Every tool that ci and synth call, with its version
tools-check:
	@for tool in $(TOOLS_USED) verilator verilator_coverage slang sby yosys yosys-abc cocotb-config $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
	@$(sim_version)
	@$(synth_version)
	@verilator --version
	@slang --version
	@$(PYTHON) -c "import cocotb, cocotbext.axi, cocotb_coverage; print('cocotb', cocotb.__version__)"

# Lint of each shipped build, and of the bound checkers with the RTL

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS)
SLANG_LINT := slang --top $(TOP) --quiet -Werror

lint: lint-verilator lint-verilator-macros lint-slang lint-slang-macros lint-checkers

lint-verilator:
	$(VERILATOR_LINT) -f $(RTL_F)

lint-verilator-macros:
	$(VERILATOR_LINT) +define+$(MACRO_DEFINE) $(MACRO_MODEL) -f $(RTL_F)

lint-slang:
	$(SLANG_LINT) -f $(RTL_F)

lint-slang-macros:
	$(SLANG_LINT) +define+$(MACRO_DEFINE) $(MACRO_MODEL) -f $(RTL_F)

lint-checkers:
	$(SLANG_LINT) -f $(RTL_F) -f $(CHECKERS_F)

# Design rules on the elaborated RTL, for both builds

elab:
	$(ELAB_LINT) $(call elab_top,$(TOP)) $(call elab_files,$(RTL_F))
	$(ELAB_LINT) $(call elab_top,$(TOP)) $(call elab_define,$(MACRO_DEFINE)) \
	  $(call elab_trusted,$(MACRO_MODEL)) $(call elab_files,$(RTL_F))

# Tests
#
# A job is name|module|top|seed|simulator arguments|more sources. Top-level
# tests run on adm_top at the product size unless GROUPS.<module> is set.
# Unit benches name their own top, parameters and sources below. A module
# without a seed here takes SEED_DEFAULT.

SEED_DEFAULT := 1009
SEED.test_pricing := 1103
SEED.test_protocol := 1201
SEED.test_random := 1307
SEED.test_registers := 1409
SEED.test_stress := 1511
SEED.test_targets := 1601
SEED.test_speculation := 1709
SEED.test_store := 2111
SEED.test_sched := 2203
SEED.test_net := 2309
SEED.test_conflate := 2417
SEED.test_recovery := 1811
SEED.test_stamp_order := 1901
SEED.test_worst := 1913
SEED.test_model := 0

# Top-level modules that run at the formal size
GROUPS.test_soak := 4
GROUPS.test_counters := 4
GROUPS.test_coverage_unrouted := 4
GROUPS.test_service_cases := 4
GROUPS.test_worst := 4

TOP_TESTS := $(basename $(notdir $(wildcard dv/tests/test_*.py)))
UNIT_TESTS := $(wildcard dv/unit/*/test_*.py)

# The longest modules, longest first. Test and mutant runs start them ahead
# of the rest, so that their last jobs end close together.
TEST_FIRST := test_counters test_worst test_store test_config test_random test_service \
	test_targets test_soak test_weights test_service_cases

# Top-level tests that run once more from a random start state
RANDOM_INIT_TESTS := $(filter test_registers test_stress,$(TOP_TESTS))
RANDOM_INIT_SEED := 4099

UNIT_TOP.store := adm_store
UNIT_TOP.sched := adm_sched
UNIT_TOP.net := adm_net_tb
UNIT_TOP.conflate := adm_conflate
UNIT_ARGS.store := $(call sim_param,GROUPS,4)
UNIT_ARGS.sched := $(call sim_param,GROUPS,16)
UNIT_ARGS.conflate := $(call sim_param,GROUPS,4)
UNIT_FILES.net := dv/unit/net/adm_net_tb.v

seed_of = $(or $(SEED.$(1)),$(SEED_DEFAULT))
unit_of = $(notdir $(patsubst %/,%,$(dir $(1))))
module_of = $(basename $(notdir $(1)))

top_job = '$(1)|dv/tests/$(1).py|$(TOP)|$(call seed_of,$(1))|$(call sim_param,GROUPS,$(or $(GROUPS.$(1)),$(GROUPS))) $(ARGS.$(1))'
random_init_job = '$(1)_random_init|dv/tests/$(1).py|$(TOP)|$(call seed_of,$(1))|$(call sim_param,GROUPS,$(GROUPS)) $(call sim_random_init,$(RANDOM_INIT_SEED),$(TOP))'
unit_job = '$(call module_of,$(1))|$(1)|$(or $(UNIT_TOP.$(call unit_of,$(1))),adm_$(call unit_of,$(1)))|$(call seed_of,$(call module_of,$(1)))|$(UNIT_ARGS.$(call unit_of,$(1)))|$(UNIT_FILES.$(call unit_of,$(1)))'

TEST_JOBS := $(foreach test,$(TOP_TESTS),$(call top_job,$(test))) \
	$(foreach test,$(RANDOM_INIT_TESTS),$(call random_init_job,$(test))) \
	$(foreach test,$(UNIT_TESTS),$(call unit_job,$(test))) \
	$(if $(wildcard dv/model/test_model.py),'test_model|dv/model/test_model.py|pytest|0')

RUN_TESTS = $(PYTHON) dv/run_tests.py --jobs $(JOBS) --files $(RTL_F) $(CHECKERS_F) \
	--first '$(TEST_FIRST)'

test:
	$(RUN_TESTS) $(SIM_RUNNER_ARGS) --build $(BUILD)/test $(TEST_JOBS)

# The top-level tests on Verilator, built once and run per module, so that
# line and branch coverage can be taken later (COVERAGE=1)

VERILATOR_DIR := $(BUILD)/verilator
VERILATOR_BIN := $(VERILATOR_DIR)/obj/Vtop
COCOTB_LIB_DIR = $(shell cocotb-config --lib-dir)
COCOTB_SHARE = $(shell cocotb-config --share)
VERILATOR_COVERAGE := $(if $(COVERAGE),--coverage-line --coverage-toggle off)

$(VERILATOR_BIN): $(shell cat $(RTL_F) $(CHECKERS_F) 2>/dev/null | grep -v "^+") $(wildcard rtl/*.vh)
	mkdir -p $(VERILATOR_DIR)
	verilator --cc --vpi --public-flat-rw --prefix Vtop -o Vtop --Mdir $(VERILATOR_DIR)/obj \
	  --exe --build -j $(JOBS) --timing --assert --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style $(VERILATOR_COVERAGE) \
	  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  --top-module $(TOP) -GGROUPS=$(GROUPS) -f $(RTL_F) -f $(CHECKERS_F)

VERILATOR_TEST_JOBS := $(foreach test,$(TOP_TESTS),'$(test)|dv/tests/$(test).py|$(TOP)|$(call seed_of,$(test))')

test-verilator: $(VERILATOR_BIN)
	$(RUN_TESTS) --sim '$(abspath $(VERILATOR_BIN))' --error-re '^\[\d+\] %Error' --error-time-re '^\[(\d+)\] ' \
	  --build $(VERILATOR_DIR)/run $(VERILATOR_TEST_JOBS)

# The risk gate, a block of its own with its file lists and tests

RISK_TOP := adm_risk_top
RISK_RTL_F := rtl/adm_risk.f
RISK_CHECKERS_F := rtl/checkers/risk_checkers.f
RISK_GROUPS ?= 16
RISK_SLOTS ?= 1024
RISK_VERILATOR_LINT := verilator --lint-only -Wall --top-module $(RISK_TOP) $(LINT_WAIVERS)
RISK_SLANG_LINT := slang --top $(RISK_TOP) --quiet -Werror

lint-risk:
	$(RISK_VERILATOR_LINT) -f $(RISK_RTL_F)
	$(RISK_VERILATOR_LINT) +define+$(MACRO_DEFINE) $(MACRO_MODEL) -f $(RISK_RTL_F)
	$(RISK_SLANG_LINT) -f $(RISK_RTL_F)
	$(RISK_SLANG_LINT) +define+$(MACRO_DEFINE) $(MACRO_MODEL) -f $(RISK_RTL_F)
	$(RISK_SLANG_LINT) -f $(RISK_RTL_F) -f $(RISK_CHECKERS_F)

elab-risk:
	$(ELAB_LINT) $(call elab_top,$(RISK_TOP)) $(call elab_files,$(RISK_RTL_F))
	$(ELAB_LINT) $(call elab_top,$(RISK_TOP)) $(call elab_define,$(MACRO_DEFINE)) \
	  $(call elab_trusted,$(MACRO_MODEL)) $(call elab_files,$(RISK_RTL_F))

# Gate tests run at the product size unless RISK_SIZE.<module> names
# other GROUPS and SLOTS. RISK_TESTS picks modules by name.
RISK_ALL_TESTS := $(basename $(notdir $(wildcard dv/risk/tests/test_*.py)))
RISK_TESTS ?= $(RISK_ALL_TESTS)
risk_size = $(or $(RISK_SIZE.$(1)),$(RISK_GROUPS) $(RISK_SLOTS))

# The GROUP and SLOT_RANGE codes need field values past the instance, which
# the product size cannot give
RISK_SIZE.test_checks := 12 256
risk_size_args = $(call sim_param,GROUPS,$(word 1,$(call risk_size,$(1)))) $(call sim_param,SLOTS,$(word 2,$(call risk_size,$(1))))
risk_job = '$(1)|dv/risk/tests/$(1).py|$(RISK_TOP)|$(call seed_of,$(1))|$(call risk_size_args,$(1)) $(ARGS.$(1))'
# Gate modules that run once more from a random start state
RISK_RANDOM_INIT_TESTS := $(filter test_reset,$(RISK_TESTS))
risk_random_init_job = '$(1)_random_init|dv/risk/tests/$(1).py|$(RISK_TOP)|$(call seed_of,$(1))|$(call risk_size_args,$(1)) $(call sim_random_init,$(RANDOM_INIT_SEED),$(RISK_TOP))'

RISK_TEST_JOBS := $(foreach test,$(RISK_TESTS),$(call risk_job,$(test))) \
	$(foreach test,$(RISK_RANDOM_INIT_TESTS),$(call risk_random_init_job,$(test))) \
	$(if $(wildcard dv/risk/test_model.py),'test_risk_model|dv/risk/test_model.py|pytest|0')

test-risk:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --files $(RISK_RTL_F) $(RISK_CHECKERS_F) \
	  $(SIM_RUNNER_ARGS) --build $(BUILD)/test-risk $(RISK_TEST_JOBS)

# Mutants: each row of the table on a copy of rtl/, against its named test.
# MUTANT_REUSE names the build folder of a test run made just before on the
# same tree, as make ci does. Its outcomes of whole modules then stand for the
# unmutated runs of exactly the same jobs on the same RTL and testbench.

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --files $(RTL_F) $(CHECKERS_F) \
	  $(SIM_RUNNER_ARGS) --build $(BUILD)/mutants --table $(MUTANT_TABLE) \
	  --first '$(TEST_FIRST)' $(if $(MUTANT_REUSE),--reuse $(MUTANT_REUSE)) $(TEST_JOBS)

# The gate's mutants, each on a copy of rtl/ against its named gate test

RISK_MUTANT_TABLE ?= dv/mutants/risk_mutants.tsv
RISK_SURVIVORS := dv/mutants/risk_survivors.tsv

# MUTANT_IDS runs only the rows named, for example MUTANT_IDS="R31 R32"
MUTANT_IDS ?=

mutants-risk:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --files $(RISK_RTL_F) $(RISK_CHECKERS_F) \
	  $(SIM_RUNNER_ARGS) --build $(BUILD)/mutants-risk --table $(RISK_MUTANT_TABLE) \
	  --survivors $(RISK_SURVIVORS) $(if $(MUTANT_REUSE),--reuse $(MUTANT_REUSE)) $(RISK_TEST_JOBS) \
	  $(if $(strip $(MUTANT_IDS)),--only $(MUTANT_IDS))

# Full-size synthesis at the ASAP7 slow corner with the register file macros

ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_DIR := $(BUILD)/synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	mkdir -p $(SYNTH_DIR)
	$(call synth_run,$(TOP),$(SYNTH_DIR),syn/adm.sdc,$(RTL_F),$(MACRO_DEFINE),$(UNITS),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(SYNTH_DIR).log 2>&1 || { tail -20 $(SYNTH_DIR).log; exit 1; }
	@cat $(SYNTH_DIR)/results.rpt
	@$(call synth_layout_estimate,$(SYNTH_DIR).log)
	@echo "worst setup slack per unit before repair (ps)"
	@$(call synth_unit_slack,$(SYNTH_DIR)/endpoints.rpt)

# The gate synthesized whole, with its seven units and the kill synchronizer
# kept for slack per unit

RISK_UNITS := adm_risk_intake adm_risk_ref adm_risk_slots adm_risk_exposure \
	adm_risk_check adm_risk_egress adm_risk_csr adm_risk_sync
RISK_SYNTH_DIR := $(BUILD)/synth-risk

.PHONY: synth-risk
synth-risk:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	mkdir -p $(RISK_SYNTH_DIR)
	$(call synth_run_speed,$(RISK_TOP),$(RISK_SYNTH_DIR),syn/adm_risk.sdc,$(RISK_RTL_F),$(MACRO_DEFINE),$(RISK_UNITS),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(RISK_SYNTH_DIR).log 2>&1 || { tail -20 $(RISK_SYNTH_DIR).log; exit 1; }
	@cat $(RISK_SYNTH_DIR)/results.rpt
	@$(call synth_layout_estimate,$(RISK_SYNTH_DIR).log)
	@echo "worst setup slack per unit before repair (ps)"
	@$(call synth_unit_slack,$(RISK_SYNTH_DIR)/endpoints.rpt)

# The order-book builder, a block of its own with its file lists and tests.
# Its macro build tiles the large arrays with the 256 x 256 single-port RAM.

BOOK_TOP := adm_book_top
BOOK_RTL_F := rtl/adm_book.f
BOOK_CHECKERS_F := rtl/checkers/book_checkers.f
BOOK_MACRO_MODEL := rtl/macros/fakeram7_256x256.v
BOOK_GROUPS ?= 16
BOOK_BUCKET_BITS ?= 12
BOOK_LEAF_BITS ?= 10
BOOK_VERILATOR_LINT := verilator --lint-only -Wall --top-module $(BOOK_TOP) $(LINT_WAIVERS)
BOOK_SLANG_LINT := slang --top $(BOOK_TOP) --quiet -Werror

.PHONY: lint-book elab-book test-book synth-book

lint-book:
	$(BOOK_VERILATOR_LINT) -f $(BOOK_RTL_F)
	$(BOOK_VERILATOR_LINT) +define+$(MACRO_DEFINE) $(BOOK_MACRO_MODEL) -f $(BOOK_RTL_F)
	$(BOOK_SLANG_LINT) -f $(BOOK_RTL_F)
	$(BOOK_SLANG_LINT) +define+$(MACRO_DEFINE) $(BOOK_MACRO_MODEL) -f $(BOOK_RTL_F)
	$(BOOK_SLANG_LINT) -f $(BOOK_RTL_F) -f $(BOOK_CHECKERS_F)

elab-book:
	$(ELAB_LINT) $(call elab_top,$(BOOK_TOP)) $(call elab_files,$(BOOK_RTL_F))
	$(ELAB_LINT) $(call elab_top,$(BOOK_TOP)) $(call elab_define,$(MACRO_DEFINE)) \
	  $(call elab_trusted,$(BOOK_MACRO_MODEL)) $(call elab_files,$(BOOK_RTL_F))

# Builder tests run at the product size unless BOOK_SIZE.<module> names
# other GROUPS, BUCKET_BITS and LEAF_BITS. BOOK_TESTS picks modules by name.
# Seeds are the builder's own, so that a module named like one of the
# engine's does not share its seed.
BOOK_ALL_TESTS := $(basename $(notdir $(wildcard dv/book/tests/test_*.py)))
BOOK_TESTS ?= $(BOOK_ALL_TESTS)
book_size = $(or $(BOOK_SIZE.$(1)),$(BOOK_GROUPS) $(BOOK_BUCKET_BITS) $(BOOK_LEAF_BITS))
book_size_args = $(call sim_param,GROUPS,$(word 1,$(call book_size,$(1)))) \
	$(call sim_param,BUCKET_BITS,$(word 2,$(call book_size,$(1)))) \
	$(call sim_param,LEAF_BITS,$(word 3,$(call book_size,$(1))))

# The capacity fill needs the product's order table, and a small leaf pool
# keeps the leaf limits short. The snapshot module's sweep of 512 slots is
# the shortest that a run of 64 snapshot starts outruns. The review module
# makes about a hundred snapshot starts of one group, so its short sweep
# keeps them clear of the epoch wait that its race test must not meet.
BOOK_SIZE.test_capacity := 16 12 6
BOOK_SIZE.test_deep := 4 10 8
BOOK_SIZE.test_review := 4 8 6
BOOK_SIZE.test_review_fixes := 16 6 10
BOOK_SIZE.test_snapshots := 4 9 6

BOOK_SEED_DEFAULT := 3001
BOOK_SEED.test_capacity := 3011
BOOK_SEED.test_deep := 3019
BOOK_SEED.test_opcodes := 3023
BOOK_SEED.test_out_seq_race := 3089
BOOK_SEED.test_publish := 3037
BOOK_SEED.test_random := 3041
BOOK_SEED.test_registers := 3049
BOOK_SEED.test_reset := 3061
BOOK_SEED.test_review := 3067
BOOK_SEED.test_review_fixes := 3083
BOOK_SEED.test_snapshots := 3079
book_seed = $(or $(BOOK_SEED.$(1)),$(BOOK_SEED_DEFAULT))

book_job = '$(1)|dv/book/tests/$(1).py|$(BOOK_TOP)|$(call book_seed,$(1))|$(call book_size_args,$(1)) $(ARGS.$(1))'
# Builder modules that run once more from a random start state
BOOK_RANDOM_INIT_TESTS := $(filter test_reset test_registers,$(BOOK_TESTS))
book_random_init_job = '$(1)_random_init|dv/book/tests/$(1).py|$(BOOK_TOP)|$(call book_seed,$(1))|$(call book_size_args,$(1)) $(call sim_random_init,$(RANDOM_INIT_SEED),$(BOOK_TOP))'

# The end-to-end module runs the builder into the engine through a wrapper,
# with both blocks' file lists
BOOK_E2E_TESTS := test_end_to_end
BOOK_SIZE.test_end_to_end := 4 8 8
BOOK_E2E_FILES := rtl/adm.f rtl/checkers/checkers.f dv/book/e2e/adm_book_engine_tb.v
book_e2e_job = '$(1)|dv/book/tests/$(1).py|adm_book_engine_tb|$(call book_seed,$(1))|$(call book_size_args,$(1))|$(BOOK_E2E_FILES)'

BOOK_TEST_JOBS := $(foreach test,$(filter-out $(BOOK_E2E_TESTS),$(BOOK_TESTS)),$(call book_job,$(test))) \
	$(foreach test,$(filter $(BOOK_E2E_TESTS),$(BOOK_TESTS)),$(call book_e2e_job,$(test))) \
	$(foreach test,$(BOOK_RANDOM_INIT_TESTS),$(call book_random_init_job,$(test))) \
	$(if $(wildcard dv/book/test_model.py),'test_book_model|dv/book/test_model.py|pytest|0')

test-book:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --files $(BOOK_RTL_F) $(BOOK_CHECKERS_F) \
	  $(SIM_RUNNER_ARGS) --build $(BUILD)/test-book $(BOOK_TEST_JOBS)

# The unit benches of the order table, the level stage and the ingress, plain
# SystemVerilog with their own models, each ending on a PASSED line
BOOK_UNIT_BENCHES := orders levels ingress

.PHONY: test-book-units
test-book-units:
	@mkdir -p $(BUILD)/test-book-units
	@status=0; for unit in $(BOOK_UNIT_BENCHES); do \
	  log=$(BUILD)/test-book-units/$$unit.log; \
	  if $(SIM_PLAIN) -f dv/book/unit/$$unit/$$unit.f --top adm_book_$${unit}_tb > $$log 2>&1 && \
	    grep -q ': PASSED$$' $$log; then echo "$$unit bench: passed"; \
	  else echo "$$unit bench: FAILED"; tail -5 $$log; status=1; fi; \
	done; exit $$status

# The builder's mutants, each on a copy of rtl/ against its named builder test

BOOK_MUTANT_TABLE ?= dv/mutants/book_mutants.tsv
BOOK_SURVIVORS := dv/mutants/book_survivors.tsv

.PHONY: mutants-book
mutants-book:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --files $(BOOK_RTL_F) $(BOOK_CHECKERS_F) \
	  $(SIM_RUNNER_ARGS) --build $(BUILD)/mutants-book --table $(BOOK_MUTANT_TABLE) \
	  --survivors $(BOOK_SURVIVORS) $(if $(MUTANT_REUSE),--reuse $(MUTANT_REUSE)) $(BOOK_TEST_JOBS) \
	  $(if $(strip $(MUTANT_IDS)),--only $(MUTANT_IDS))

# The builder synthesized whole at the product size with the RAM macros, its
# six units kept for slack per unit

BOOK_UNITS := adm_book_ingress adm_book_orders adm_book_levels adm_book_alloc \
	adm_book_publish adm_book_csr
ASAP7_BOOK_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeram7_256x256.lib
BOOK_SYNTH_DIR := $(BUILD)/synth-book

synth-book:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	mkdir -p $(BOOK_SYNTH_DIR)
	$(call synth_run_speed,$(BOOK_TOP),$(BOOK_SYNTH_DIR),syn/adm_book.sdc,$(BOOK_RTL_F),$(MACRO_DEFINE),$(BOOK_UNITS),$(ASAP7_SLOW_LIBS) $(ASAP7_BOOK_MACRO_LIBS)) \
	  > $(BOOK_SYNTH_DIR).log 2>&1 || { tail -20 $(BOOK_SYNTH_DIR).log; exit 1; }
	@cat $(BOOK_SYNTH_DIR)/results.rpt
	@$(call synth_layout_estimate,$(BOOK_SYNTH_DIR).log)
	@echo "worst setup slack per unit before repair (ps)"
	@$(call synth_unit_slack,$(BOOK_SYNTH_DIR)/endpoints.rpt)

# Formal proofs, coverage and layout live in their own includes
-include formal/formal.mk
-include dv/coverage/coverage.mk
-include syn/pnr.mk

clean:
	rm -rf $(BUILD)/test $(BUILD)/verilator $(BUILD)/mutants $(BUILD)/synth $(BUILD)/synth.log $(BUILD)/coverage \
	  $(BUILD)/test-risk $(BUILD)/mutants-risk $(BUILD)/synth-risk $(BUILD)/synth-risk.log $(BUILD)/coverage-risk \
	  $(BUILD)/test-book $(BUILD)/test-book-units $(BUILD)/mutants-book $(BUILD)/synth-book $(BUILD)/synth-book.log
