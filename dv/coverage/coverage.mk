# Line and branch coverage on Verilator, with the test plan's cover points

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_TARGET := 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_REPORT := $(PYTHON) dv/coverage/report.py

# A top-level module runs at its own GROUPS.<module> size, else at 16. The
# framing tests also run at four groups, the only size where a TDEST of GROUPS
# or above can be driven.
COVERAGE_SIZES := 16 4
coverage_size_of = $(or $(GROUPS.$(1)),16)
COVERAGE_TESTS.16 := $(foreach test,$(TOP_TESTS),$(if $(filter 16,$(call coverage_size_of,$(test))),$(test)))
COVERAGE_TESTS.4 := $(sort test_protocol test_coverage_unrouted \
	$(foreach test,$(TOP_TESTS),$(if $(filter 4,$(call coverage_size_of,$(test))),$(test))))
COVERAGE_UNSIZED := $(strip $(foreach test,$(TOP_TESTS), \
	$(if $(filter $(COVERAGE_SIZES),$(call coverage_size_of,$(test))),,$(test))))

COVERAGE_SOURCES := $(shell cat $(RTL_F) $(CHECKERS_F) 2>/dev/null | grep -v "^+") $(wildcard rtl/*.vh)
coverage_bin = $(COVERAGE_DIR)/groups$(1)/obj/Vtop

# Each run also loads cover_export, which saves the cover point bins of
# that process next to its coverage.dat.
coverage_sim = env COCOTB_TEST_MODULES=$$COCOTB_TEST_MODULES,cover_export \
	PYTHONPATH=$$PYTHONPATH:$(abspath dv/coverage) $(abspath $(call coverage_bin,$(1)))
coverage_jobs = $(foreach test,$(COVERAGE_TESTS.$(1)), \
	'$(test)|dv/tests/$(test).py|$(TOP)|$(call seed_of,$(test))')

# One instrumented simulator per size
define coverage_build
$(call coverage_bin,$(1)): $(COVERAGE_SOURCES)
	mkdir -p $(COVERAGE_DIR)/groups$(1)
	verilator --cc --vpi --public-flat-rw --prefix Vtop -o Vtop --Mdir $(COVERAGE_DIR)/groups$(1)/obj \
	  --exe --build -j $(JOBS) --timing --assert --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user \
	  -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIB_DIR) -L$$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $$(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  --top-module $(TOP) -GGROUPS=$(1) -f $(RTL_F) -f $(CHECKERS_F) \
	  > $(COVERAGE_DIR)/groups$(1)/build.log 2>&1 || { tail -20 $(COVERAGE_DIR)/groups$(1)/build.log; exit 1; }
endef
$(foreach size,$(COVERAGE_SIZES),$(eval $(call coverage_build,$(size))))

.PHONY: coverage

# Both sizes run at once. A failed test still lets the report run, but fails
# the target. A module that leaves no coverage.dat or no cover point export
# fails it too.
coverage: $(foreach size,$(COVERAGE_SIZES),$(call coverage_bin,$(size)))
	@test -z "$(COVERAGE_UNSIZED)" || { echo "no coverage build for the size of $(COVERAGE_UNSIZED)"; exit 1; }
	rm -rf $(COVERAGE_DIR)/run*
	status=0; pids=""; \
	$(foreach size,$(COVERAGE_SIZES), \
	  $(RUN_TESTS) --sim '$(call coverage_sim,$(size))' \
	    --error-re '^\[\d+\] %Error' --error-time-re '^\[(\d+)\] ' \
	    --build $(COVERAGE_DIR)/run$(size) $(call coverage_jobs,$(size)) \
	    > $(COVERAGE_DIR)/run$(size).log 2>&1 & pids="$$pids $$!";) \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(foreach size,$(COVERAGE_SIZES),$(COVERAGE_DIR)/run$(size).log); \
	for size in $(COVERAGE_SIZES); do \
	  for folder in $(COVERAGE_DIR)/run$$size/*/; do \
	    for file in coverage.dat cover_points.json; do \
	      test -s $$folder$$file || { echo "missing $$folder$$file"; status=1; }; \
	    done; \
	  done; \
	done; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat --write-info $(COVERAGE_DIR)/merged.info \
	  $(COVERAGE_DIR)/run*/*/coverage.dat || status=1; \
	$(COVERAGE_REPORT) --data $(COVERAGE_DIR)/merged.dat --info $(COVERAGE_DIR)/merged.info \
	  --exclusions $(COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) \
	  --holes $(COVERAGE_DIR)/holes.txt --cover $(COVERAGE_DIR)/run*/*/cover_points.json || status=1; \
	test $$status -eq 0 || { echo "coverage FAIL: see the failed tests, missing files or report above"; exit 1; }

# The risk gate, on its own instrumented models of adm_risk_top. A module
# runs at its RISK_SIZE.<module> groups and slots, so one model is built per
# size in use (16x1024, and 12x256 for test_checks). The random start state
# is a trial mode of the simulator and does not run here.

RISK_COVERAGE_DIR := $(BUILD)/coverage-risk
RISK_COVERAGE_EXCLUSIONS := dv/coverage/risk_exclusions.txt
RISK_COVERAGE_SOURCES := $(shell cat $(RISK_RTL_F) $(RISK_CHECKERS_F) 2>/dev/null | grep -v "^+") \
	$(wildcard rtl/*.vh)

risk_size_name = $(word 1,$(call risk_size,$(1)))x$(word 2,$(call risk_size,$(1)))
RISK_COVERAGE_SIZES := $(sort $(foreach test,$(RISK_TESTS),$(call risk_size_name,$(test))))
RISK_COVERAGE_TESTS = $(foreach test,$(RISK_TESTS),$(if $(filter $(1),$(call risk_size_name,$(test))),$(test)))
risk_coverage_bin = $(RISK_COVERAGE_DIR)/$(1)/obj/Vtop

risk_coverage_sim = env COCOTB_TEST_MODULES=$$COCOTB_TEST_MODULES,risk_cover_export \
	PYTHONPATH=$$PYTHONPATH:$(abspath dv/coverage) $(abspath $(call risk_coverage_bin,$(1)))
risk_coverage_jobs = $(foreach test,$(call RISK_COVERAGE_TESTS,$(1)), \
	'$(test)|dv/risk/tests/$(test).py|$(RISK_TOP)|$(call seed_of,$(test))')

define risk_coverage_build
$(call risk_coverage_bin,$(1)): $(RISK_COVERAGE_SOURCES)
	mkdir -p $(RISK_COVERAGE_DIR)/$(1)
	verilator --cc --vpi --public-flat-rw --prefix Vtop -o Vtop --Mdir $(RISK_COVERAGE_DIR)/$(1)/obj \
	  --exe --build -j $(JOBS) --timing --assert --timescale 1ns/1ps \
	  -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user \
	  -LDFLAGS "-Wl,-rpath,$$(COCOTB_LIB_DIR) -L$$(COCOTB_LIB_DIR) -lcocotbvpi_verilator" \
	  $$(COCOTB_SHARE)/lib/verilator/verilator.cpp \
	  --top-module $(RISK_TOP) -GGROUPS=$(word 1,$(subst x, ,$(1))) -GSLOTS=$(word 2,$(subst x, ,$(1))) \
	  -f $(RISK_RTL_F) -f $(RISK_CHECKERS_F) \
	  > $(RISK_COVERAGE_DIR)/$(1)/build.log 2>&1 || { tail -20 $(RISK_COVERAGE_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach size,$(RISK_COVERAGE_SIZES),$(eval $(call risk_coverage_build,$(size))))

.PHONY: coverage-risk

# Every size runs at once. A failed module still lets the report run but
# fails the target, and so does a module that leaves no coverage.dat or no
# cover point export.
coverage-risk: $(foreach size,$(RISK_COVERAGE_SIZES),$(call risk_coverage_bin,$(size)))
	rm -rf $(RISK_COVERAGE_DIR)/run* $(RISK_COVERAGE_DIR)/merged.*
	@start=$$(date +%s); status=0; pids=""; \
	$(foreach size,$(RISK_COVERAGE_SIZES), \
	  $(PYTHON) dv/run_tests.py --jobs $(JOBS) --files $(RISK_RTL_F) $(RISK_CHECKERS_F) \
	    --sim '$(call risk_coverage_sim,$(size))' \
	    --error-re '^\[\d+\] %Error' --error-time-re '^\[(\d+)\] ' \
	    --build $(RISK_COVERAGE_DIR)/run$(size) $(call risk_coverage_jobs,$(size)) \
	    > $(RISK_COVERAGE_DIR)/run$(size).log 2>&1 & pids="$$pids $$!";) \
	for pid in $$pids; do wait $$pid || status=1; done; \
	cat $(foreach size,$(RISK_COVERAGE_SIZES),$(RISK_COVERAGE_DIR)/run$(size).log); \
	$(foreach size,$(RISK_COVERAGE_SIZES),$(foreach test,$(call RISK_COVERAGE_TESTS,$(size)), \
	  for file in coverage.dat cover_points.json; do \
	    test -s $(RISK_COVERAGE_DIR)/run$(size)/$(test)/$$file || \
	      { echo "missing $(RISK_COVERAGE_DIR)/run$(size)/$(test)/$$file"; status=1; }; \
	  done;)) \
	verilator_coverage --write $(RISK_COVERAGE_DIR)/merged.dat --write-info $(RISK_COVERAGE_DIR)/merged.info \
	  $(RISK_COVERAGE_DIR)/run*/*/coverage.dat || status=1; \
	$(COVERAGE_REPORT) --data $(RISK_COVERAGE_DIR)/merged.dat --info $(RISK_COVERAGE_DIR)/merged.info \
	  --rtl 'rtl/adm_risk_*.v' --expect-points --exclusions $(RISK_COVERAGE_EXCLUSIONS) --target $(COVERAGE_TARGET) \
	  --holes $(RISK_COVERAGE_DIR)/holes.txt --points 'risk.*' \
	  --cover $(RISK_COVERAGE_DIR)/run*/*/cover_points.json || status=1; \
	echo "coverage-risk took $$(($$(date +%s) - start)) s"; \
	test $$status -eq 0 || { echo "coverage-risk FAIL: see the failed tests, missing files or report above"; exit 1; }
