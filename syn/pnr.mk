# Layout unit by unit, equivalence of each routed netlist, and the
# synthesized top in the simulator from an unknown start

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4

# adm_net_outright is two copies of one lane, so the lane stands for it
PNR_UNITS ?= adm_qual adm_csr adm_ingress adm_sched adm_net_spread \
	adm_net_outright_lane adm_store adm_conflate

unit_dir = $(abspath $(PNR_DIR)/$(1))
unit_netlist = $(call unit_dir,$(1))/synth/$(1).v
unit_results = $(call unit_dir,$(1))/flow/results/asap7/$(1)/base
unit_reports = $(call unit_dir,$(1))/flow/reports/asap7/$(1)/base
unit_logs = $(call unit_dir,$(1))/flow/logs/asap7/$(1)/base
unit_status = $(call unit_dir,$(1))/status

.PHONY: pnr equiv gate-sim $(addprefix pnr-,$(PNR_UNITS)) $(addprefix equiv-,$(PNR_UNITS))

# Pass criteria of a layout: no unrouted net, no router violation, and no
# negative setup or hold slack at either corner
define pnr_judge
awk 'BEGIN { bad = "" } \
	$$1 == "slack" && $$4 == "none" { next } \
	$$1 == "slack" { if ($$4 !~ /^-?[0-9.]+$$/) bad = bad " unparsed:" $$0; \
	  else if ($$4 + 0 < 0) bad = bad " " $$3 "@" $$2 "=" $$4; checks++ } \
	$$1 == "unrouted_nets" { routed = 1; if ($$2 != "0") bad = bad " unrouted=" $$2 } \
	$$1 == "route_drc" { drc = 1; if ($$2 != "0") bad = bad " drc=" $$2 } \
	END { if (!routed || !drc || checks < 4) bad = bad " incomplete report"; \
	  print (bad == "" ? "pass" : "fail" bad) }' $(1)
endef

# Synthesis of the unit alone, then the stock flow with the router
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	rm -rf $(call unit_dir,$*)
	mkdir -p $(call unit_dir,$*)/synth
	echo "synthesis failed" > $(call unit_status,$*)
	$(call synth_unit,$*,$(RTL_F),$(MACRO_DEFINE),syn/adm.sdc,$(call unit_dir,$*)/synth/stages,$(call unit_netlist,$*),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(call unit_dir,$*)/synth.log 2>&1
	echo "layout failed" > $(call unit_status,$*)
	MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  UNIT=$* ADM_NETLIST=$(call unit_netlist,$*) WORK_HOME=$(call unit_dir,$*)/flow \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish \
	  > $(call unit_dir,$*)/flow.log 2>&1 || { tail -20 $(call unit_dir,$*)/flow.log; exit 1; }
	$(call pnr_judge,$(call unit_reports,$*)/6_signoff.rpt) > $(call unit_status,$*)
	@echo "$*: `cat $(call unit_status,$*)`"; cat $(call unit_reports,$*)/6_signoff.rpt
	@test "`cat $(call unit_status,$*)`" = pass

# Every engine unit and the whole risk gate are laid out and their routed
# netlists checked, and the target fails if any of them did not pass both
pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || echo "$$unit: layout did not pass"; \
	  $(MAKE) --no-print-directory equiv-$$unit || echo "$$unit: equivalence not proved"; \
	done
	@$(MAKE) --no-print-directory pnr-risk || echo "$(RISK_TOP): layout did not pass"
	@$(MAKE) --no-print-directory equiv-risk || echo "$(RISK_TOP): equivalence not proved"
	@failed=0; for unit in $(PNR_UNITS) $(RISK_TOP); do \
	  folder=$(PNR_DIR)/$$unit; test $$unit = $(RISK_TOP) && folder=$(RISK_PNR_DIR); \
	  layout=`cat $$folder/status 2>/dev/null || echo "not run"`; \
	  equiv=`cat $$folder/equiv_status 2>/dev/null || echo "not run"`; \
	  printf '%-24s layout %-40s equivalence %s\n' $$unit "$$layout" "$$equiv"; \
	  case "$$layout $$equiv" in "pass pass"|"pass pass ("*) ;; *) failed=1 ;; esac; \
	done; exit $$failed

# Equivalence of each routed netlist to the RTL, guided by the hints of
# its own synthesis
$(addprefix equiv-,$(PNR_UNITS)): equiv-%:
	rm -rf $(call unit_dir,$*)/equiv
	mkdir -p $(call unit_dir,$*)/equiv/in
	echo "not run" > $(call unit_dir,$*)/equiv_status
	test -f $(call unit_results,$*)/6_final.v
	cp $(call unit_results,$*)/6_final.v $(call unit_dir,$*)/equiv/in/net.v
	cp -r $(call unit_dir,$*)/synth/stages $(call unit_dir,$*)/equiv/in/stages
	$(call equiv_ref,$*,$(RTL_F),$(MACRO_DEFINE),$(call unit_dir,$*)/equiv/in/ref.v,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(call unit_dir,$*)/equiv/ref.log 2>&1
	$(call equiv_job,$(call unit_dir,$*)/equiv/job.yaml,$*,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS))
	$(call equiv_run,$(call unit_dir,$*)/equiv,job.yaml) > $(call unit_dir,$*)/equiv/equiv.log 2>&1; \
	  code=$$?; echo "$*: equivalence exit $$code"; \
	  if [ $$code -eq 0 ]; then echo pass; else echo "fail (exit $$code)"; fi > $(call unit_dir,$*)/equiv_status; \
	  exit $$code

equiv:
	@failed=0; for unit in $(PNR_UNITS) risk; do \
	  $(MAKE) --no-print-directory equiv-$$unit || failed=1; \
	done; exit $$failed

# The synthesized top from X, with the kit's cell models and no timing. The
# bound checkers have nothing to bind to in a netlist, so they stay out.
GATE_DIR := $(PNR_DIR)/gate
GATE_NETLIST := $(SYNTH_DIR)/$(TOP).v
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The whole of test_pricing runs on the netlist, in about 20 minutes.
# GATE_TEST_FILTER names a single case for a quicker run.
GATE_TEST ?= test_pricing
GATE_TEST_FILTER ?=

$(GATE_NETLIST):
	$(MAKE) synth

gate-sim: $(GATE_NETLIST)
	mkdir -p $(GATE_DIR)
	printf '%s\n' $(abspath $(GATE_NETLIST)) $(abspath $(MACRO_MODEL)) $(ASAP7_CELL_MODELS) \
	  > $(GATE_DIR)/netlist.f
	$(PYTHON) dv/run_tests.py --jobs 1 --files $(abspath $(GATE_DIR)/netlist.f) \
	  $(SIM_RUNNER_ARGS) --timeout 3000 --build $(GATE_DIR) \
	  'gate_reset|dv/gate/test_gate_reset.py|$(TOP)|1|$(SIM_GATE_ARGS)'
	$(if $(GATE_TEST_FILTER),COCOTB_TEST_FILTER='$(GATE_TEST_FILTER)') \
	  $(PYTHON) dv/run_tests.py --jobs 1 --files $(abspath $(GATE_DIR)/netlist.f) \
	  $(SIM_RUNNER_ARGS) --timeout 7200 --build $(GATE_DIR) \
	  '$(GATE_TEST)|dv/tests/$(GATE_TEST).py|$(TOP)|$(call seed_of,$(GATE_TEST))|$(SIM_GATE_ARGS)'

# gate-sim-risk: the synthesized risk gate from X, with the same cell models
# and the register-file model behind its 16 macros. The netlist has no
# parameters left, so a wrapper gives the testbench the product size.

RISK_GATE_DIR := $(PNR_DIR)/gate-risk
RISK_GATE_NETLIST := $(RISK_SYNTH_DIR)/$(RISK_TOP).v
RISK_GATE_TB := dv/gate/adm_risk_gate_tb.v

# test_limits drives every check up to the position limit at the product
# size and uses the ports only. RISK_GATE_TEST_FILTER names a single case.
RISK_GATE_TEST ?= test_limits
RISK_GATE_TEST_FILTER ?=

.PHONY: gate-sim-risk

$(RISK_GATE_NETLIST):
	$(MAKE) synth-risk

# Both runs go ahead, and the target fails if either failed
gate-sim-risk: $(RISK_GATE_NETLIST)
	mkdir -p $(RISK_GATE_DIR)
	printf '%s\n' +incdir+$(abspath rtl) $(abspath $(RISK_GATE_NETLIST)) $(abspath $(MACRO_MODEL)) \
	  $(ASAP7_CELL_MODELS) $(abspath $(RISK_GATE_TB)) > $(RISK_GATE_DIR)/netlist.f
	@grep -c '^ *fakeregfile_128x64 ' $(RISK_GATE_NETLIST) | sed 's/^/register-file macros in the netlist: /'
	@failed=0; \
	$(PYTHON) dv/run_tests.py --jobs 1 --files $(abspath $(RISK_GATE_DIR)/netlist.f) \
	  $(SIM_RUNNER_ARGS) --timeout 3000 --build $(RISK_GATE_DIR) \
	  'gate_risk_reset|dv/gate/test_gate_risk_reset.py|adm_risk_gate_tb|$(SEED_DEFAULT)|$(SIM_GATE_ARGS)' \
	  || failed=1; \
	$(if $(RISK_GATE_TEST_FILTER),COCOTB_TEST_FILTER='$(RISK_GATE_TEST_FILTER)') \
	  $(PYTHON) dv/run_tests.py --jobs 1 --files $(abspath $(RISK_GATE_DIR)/netlist.f) \
	  $(SIM_RUNNER_ARGS) --timeout 7200 --build $(RISK_GATE_DIR) \
	  '$(RISK_GATE_TEST)|dv/risk/tests/$(RISK_GATE_TEST).py|adm_risk_gate_tb|$(call seed_of,$(RISK_GATE_TEST))|$(SIM_GATE_ARGS)' \
	  || failed=1; \
	exit $$failed

# Hold buffers of a layout from the repair's own reports in the logs of
# every stage, appended to a report as "hold_buffers N". The repair runs
# after the clock tree and after global routing, and the setup repair of the
# floorplan may fix hold too. It runs as a make call of its own after the
# flow.
.PHONY: hold-report
hold-report:
	@test -n "$(HOLD_LOG_DIR)" && test -n "$(HOLD_REPORT)"
	echo "hold_buffers `$(call pnr_hold_buffers,$(wildcard $(HOLD_LOG_DIR)/[0-9]_*.log))`" >> $(HOLD_REPORT)

# Whole engine
#
# adm_top at full size, from the same config, SDC and flow as the units. Its
# sign-off report adds its size, the port delays and the worst path between
# two units at each corner.

TOP_LAYOUT := adm_top
TOP_EQUIV_BUDGET ?= 3000

# The top's own report lines must all be there: its size, a minimum and a
# maximum delay on every port, and a numeric crossing slack for each corner
# and check
define top_report_judge
awk 'BEGIN { bad = "" } \
	$$1 == "cells" { cells = 1 } \
	$$1 == "port_delays" { ports = 1; if ($$3 != "0") bad = bad " port_delays:" $$3 } \
	$$1 == "size" { bad = bad " size:" $$0 } \
	$$1 == "hold_buffers" { hold = 1; if ($$2 !~ /^[0-9]+$$/) bad = bad " hold_buffers:" $$2 } \
	$$1 == "crossing" { if ($$4 ~ /^-?[0-9.]+$$/) crossings++; else bad = bad " crossing:" $$2 "/" $$3 } \
	END { if (!cells || !ports || !hold || crossings < 4) bad = bad " incomplete top report"; \
	  print (bad == "" ? "pass" : "fail" bad) }' $(1)
endef

.PHONY: pnr-top equiv-top

pnr-top:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	rm -rf $(call unit_dir,$(TOP_LAYOUT))
	mkdir -p $(call unit_dir,$(TOP_LAYOUT))/synth
	echo "synthesis failed" > $(call unit_status,$(TOP_LAYOUT))
	$(call synth_unit,$(TOP_LAYOUT),$(RTL_F),$(MACRO_DEFINE),syn/adm.sdc,$(call unit_dir,$(TOP_LAYOUT))/synth/stages,$(call unit_netlist,$(TOP_LAYOUT)),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(call unit_dir,$(TOP_LAYOUT))/synth.log 2>&1
	echo "layout failed" > $(call unit_status,$(TOP_LAYOUT))
	MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  UNIT=$(TOP_LAYOUT) ADM_NETLIST=$(call unit_netlist,$(TOP_LAYOUT)) WORK_HOME=$(call unit_dir,$(TOP_LAYOUT))/flow \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish \
	  > $(call unit_dir,$(TOP_LAYOUT))/flow.log 2>&1 || { tail -20 $(call unit_dir,$(TOP_LAYOUT))/flow.log; exit 1; }
	$(MAKE) --no-print-directory hold-report HOLD_LOG_DIR=$(call unit_logs,$(TOP_LAYOUT)) \
	  HOLD_REPORT=$(call unit_reports,$(TOP_LAYOUT))/6_signoff.rpt
	layout=`$(call pnr_judge,$(call unit_reports,$(TOP_LAYOUT))/6_signoff.rpt)`; \
	  top=`$(call top_report_judge,$(call unit_reports,$(TOP_LAYOUT))/6_signoff.rpt)`; \
	  if [ "$$top" = pass ]; then echo "$$layout"; else echo "$$layout, top report $$top"; fi \
	  > $(call unit_status,$(TOP_LAYOUT))
	@echo "$(TOP_LAYOUT): `cat $(call unit_status,$(TOP_LAYOUT))`"; cat $(call unit_reports,$(TOP_LAYOUT))/6_signoff.rpt
	@case "`cat $(call unit_status,$(TOP_LAYOUT))`" in pass) ;; *) exit 1 ;; esac

equiv-top:
	rm -rf $(call unit_dir,$(TOP_LAYOUT))/equiv
	mkdir -p $(call unit_dir,$(TOP_LAYOUT))/equiv/in
	echo "not run" > $(call unit_dir,$(TOP_LAYOUT))/equiv_status
	test -f $(call unit_results,$(TOP_LAYOUT))/6_final.v
	cp $(call unit_results,$(TOP_LAYOUT))/6_final.v $(call unit_dir,$(TOP_LAYOUT))/equiv/in/net.v
	cp -r $(call unit_dir,$(TOP_LAYOUT))/synth/stages $(call unit_dir,$(TOP_LAYOUT))/equiv/in/stages
	$(call equiv_ref,$(TOP_LAYOUT),$(RTL_F),$(MACRO_DEFINE),$(call unit_dir,$(TOP_LAYOUT))/equiv/in/ref.v,$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)) \
	  > $(call unit_dir,$(TOP_LAYOUT))/equiv/ref.log 2>&1
	$(call equiv_job,$(call unit_dir,$(TOP_LAYOUT))/equiv/job.yaml,$(TOP_LAYOUT),$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS),$(TOP_EQUIV_BUDGET),$(PNR_CORES))
	start=`date +%s`; \
	  $(call equiv_run,$(call unit_dir,$(TOP_LAYOUT))/equiv,job.yaml) > $(call unit_dir,$(TOP_LAYOUT))/equiv/equiv.log 2>&1; \
	  code=$$?; seconds=$$((`date +%s` - start)); \
	  if [ $$code -eq 0 ]; then echo "pass ($$seconds s)"; \
	  else echo "not proved (exit $$code after $$seconds s, budget $(TOP_EQUIV_BUDGET) s)"; fi \
	  > $(call unit_dir,$(TOP_LAYOUT))/equiv_status; \
	  echo "$(TOP_LAYOUT): equivalence `cat $(call unit_dir,$(TOP_LAYOUT))/equiv_status`"; \
	  exit $$code

# Risk gate, laid out whole
#
# The gate goes through synthesis at full size (16 groups, 1,024 slots) and
# the stock flow as one design, from the same config as the engine's units
# and its own constraints. Besides the sign-off figures it reports its size,
# the hold buffers and the paths that its microarchitecture watches.

RISK_PNR_DIR = $(abspath $(PNR_DIR)/risk)
RISK_NETLIST = $(RISK_PNR_DIR)/synth/$(RISK_TOP).v
RISK_RESULTS = $(RISK_PNR_DIR)/flow/results/asap7/$(RISK_TOP)/base
RISK_REPORTS = $(RISK_PNR_DIR)/flow/reports/asap7/$(RISK_TOP)/base
RISK_LOGS = $(RISK_PNR_DIR)/flow/logs/asap7/$(RISK_TOP)/base
RISK_LIBS = $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)

# The gate's own figures must all be there and parse, every path must have
# met both checks at both corners, and every port must be timed
define risk_judge
awk 'BEGIN { bad = "" } \
	$$1 == "cells" || $$1 == "core_area" || $$1 == "hold_buffers" { \
	  if ($$2 !~ /^[0-9.]+$$/) bad = bad " unparsed:" $$0; figures++ } \
	$$1 == "path" { if ($$5 !~ /^-?[0-9.]+$$/) bad = bad " unparsed:" $$0; \
	  else if ($$5 + 0 < 0) bad = bad " " $$2 "@" $$3 "_" $$4 "=" $$5; paths++ } \
	$$1 == "unconstrained_ports" { ports = 1; if ($$2 != "0") bad = bad " unconstrained_ports=" $$2 } \
	END { if (figures < 3 || paths < 8 || !ports) bad = bad " incomplete report"; \
	  print (bad == "" ? "pass" : "fail" bad) }' $(1)
endef

.PHONY: pnr-risk equiv-risk

pnr-risk:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to OpenROAD-flow-scripts" >&2; exit 1; }
	rm -rf $(RISK_PNR_DIR)
	mkdir -p $(RISK_PNR_DIR)/synth
	echo "synthesis failed" > $(RISK_PNR_DIR)/status
	$(call synth_block_speed,$(RISK_TOP),$(RISK_RTL_F),$(MACRO_DEFINE),syn/adm_risk.sdc,$(RISK_PNR_DIR)/synth/stages,$(RISK_NETLIST),$(RISK_LIBS)) \
	  > $(RISK_PNR_DIR)/synth.log 2>&1
	echo "layout failed" > $(RISK_PNR_DIR)/status
	MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  UNIT=$(RISK_TOP) ADM_NETLIST=$(RISK_NETLIST) WORK_HOME=$(RISK_PNR_DIR)/flow \
	  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) finish \
	  > $(RISK_PNR_DIR)/flow.log 2>&1 || { tail -20 $(RISK_PNR_DIR)/flow.log; exit 1; }
	$(MAKE) --no-print-directory hold-report HOLD_LOG_DIR=$(RISK_LOGS) HOLD_REPORT=$(RISK_REPORTS)/6_gate.rpt
	{ $(call pnr_judge,$(RISK_REPORTS)/6_signoff.rpt); $(call risk_judge,$(RISK_REPORTS)/6_gate.rpt); } | \
	  awk '{ status = status ($$1 == "pass" ? "" : " " $$0) } END { print (status == "" ? "pass" : substr(status, 2)) }' \
	  > $(RISK_PNR_DIR)/status
	@cat $(RISK_REPORTS)/6_signoff.rpt $(RISK_REPORTS)/6_gate.rpt
	@echo "$(RISK_TOP): `cat $(RISK_PNR_DIR)/status`"; test "`cat $(RISK_PNR_DIR)/status`" = pass

# The routed gate against its RTL, guided by the hints of its synthesis. The
# proof took about two minutes on three threads, and the budget of 40 minutes
# leaves room for a loaded machine. Only exit 0 passes.
RISK_EQUIV_DIR = $(RISK_PNR_DIR)/equiv
RISK_EQUIV_BUDGET ?= 2400

equiv-risk:
	rm -rf $(RISK_EQUIV_DIR)
	mkdir -p $(RISK_EQUIV_DIR)/in
	echo "not run" > $(RISK_PNR_DIR)/equiv_status
	test -f $(RISK_RESULTS)/6_final.v
	cp $(RISK_RESULTS)/6_final.v $(RISK_EQUIV_DIR)/in/net.v
	cp -r $(RISK_PNR_DIR)/synth/stages $(RISK_EQUIV_DIR)/in/stages
	$(call equiv_ref,$(RISK_TOP),$(RISK_RTL_F),$(MACRO_DEFINE),$(RISK_EQUIV_DIR)/in/ref.v,$(RISK_LIBS)) \
	  > $(RISK_EQUIV_DIR)/ref.log 2>&1
	$(call equiv_job,$(RISK_EQUIV_DIR)/job.yaml,$(RISK_TOP),$(RISK_LIBS),$(RISK_EQUIV_BUDGET))
	start=`date +%s`; $(call equiv_run,$(RISK_EQUIV_DIR),job.yaml) > $(RISK_EQUIV_DIR)/equiv.log 2>&1; \
	  code=$$?; seconds=$$((`date +%s` - start)); \
	  echo "$(RISK_TOP): equivalence exit $$code after $$seconds s"; \
	  if [ $$code -eq 0 ]; then echo "pass ($$seconds s)"; else echo "fail (exit $$code after $$seconds s)"; fi \
	  > $(RISK_PNR_DIR)/equiv_status; \
	  exit $$code
