# Commands, options and messages of the simulator, synthesis, router and
# equivalence checker. The top-level Makefile includes this file and speaks
# only of the variables below, so another tool set needs only a new copy.

SIM := poppy
SYNTH := gatesyn
PNR := laypnr
EQUIV := eqcheck

TOOLS_USED := $(SIM) $(SYNTH)

# Simulation

# The test runner fills in {files} (one file list), {top} and {args}. Each
# run gets one thread, because the runner starts several runs at once.
COCOTB_VPI = $(shell cocotb-config --lib-name-path vpi icarus)
SIM_COCOTB = $(SIM) sim -f {files} --top {top} --timescale 1ns/1ps --threads 1 -vpi $(COCOTB_VPI) {args}

sim_param = -G $(1)=$(2)

# A plain SystemVerilog testbench run in one call. The simulator exits
# non-zero on $error, $fatal or a failed assertion.
SIM_PLAIN = $(SIM) sim --timescale 1ns/1ps --threads 1
sim_define = -D $(1)
sim_random_init = --two-state=random:$(1) --two-state-module $(2)

# Reports of the simulator. A failed assertion or $error prints the first
# line and then the time in ps on the second. A build error names its file.
SIM_ERROR_RE = ^ERROR: 
SIM_ERROR_TIME_RE = ^\s+Time: (\d+)
SIM_TICKS_PER_NS = 1000
SIM_BUILD_ERROR_RE = ^(\S+:\d+|$(SIM)): error: 

SIM_RUNNER_ARGS = \
	--sim '$(SIM_COCOTB)' \
	--error-re '$(SIM_ERROR_RE)' \
	--error-time-re '$(SIM_ERROR_TIME_RE)' \
	--ticks-per-ns $(SIM_TICKS_PER_NS) \
	--build-error-re '$(SIM_BUILD_ERROR_RE)'

sim_version = $(SIM) --version

# A netlist runs without its specify blocks, from unknown values
SIM_GATE_ARGS = -nospecify

# Design rules on the RTL (latch, loop, undriven, multiply driven). The
# macro model of the ASAP7 build is trusted and not judged.
ELAB_LINT = $(SYNTH) lint --rules chip --no-latches
elab_top = --top $(1)
elab_trusted = --ours $(1)
elab_define = +define+$(1)
elab_files = -f $(1)

synth_version = $(SYNTH) --version

# Synthesis by script: top, output folder, SDC, file list, defines, kept
# modules, then the libraries with the macros last
SYNTH_SCRIPT = tools/synth.tcl
synth_run = $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(3) $(4) '$(5)' '$(6)' $(7)

# The same with the timing-first goal, at about 4% more area
synth_run_speed = SYNTH_GOAL=speed $(call synth_run,$(1),$(2),$(3),$(4),$(5),$(6),$(7))

# The tool's estimate of the clock after layout (wires, clock tree, port
# buffers), from the synthesis log
synth_layout_estimate = grep -o -m1 'FLOW-040\] .*' $(1) || { echo "no layout estimate in $(1)" >&2; exit 1; }

# Worst setup slack per kept unit from the endpoint report. An endpoint named
# without a hierarchy separator sits in the top itself.
synth_unit_slack = awk '/^Endpoint /{ \
	name = $$2; unit = (index(name, "/") ? substr(name, 1, index(name, "/") - 1) : "(top)"); \
	slack = $$4 + 0; \
	if (!(unit in worst) || slack < worst[unit]) worst[unit] = slack } \
	END { for (unit in worst) printf "%-28s %10.1f\n", unit, worst[unit] }' $(1) | sort

# Synthesis of one unit for layout, with the settings of synth.tcl. The hints
# folder holds the inner stages and the registers that were moved or coded
# anew, which the equivalence check needs for the state machines of
# adm_ingress. Arguments: top, file list, defines, SDC, hints folder,
# netlist, then the libraries with the macros last. SYNTH_THREADS sets the
# thread count.
SYNTH_THREADS ?= 4
synth_unit = $(SYNTH) --top $(1) -f $(2) $(addprefix -D ,$(3)) --sdc $(4) \
	--same-polarity --reset rst --effort medium --threads $(SYNTH_THREADS) \
	--dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	--hints $(5) -o $(6) $(addprefix --lib ,$(7))

# Synthesis of a whole block for layout: the flags of synth_unit with the
# timing-first goal and the effort of synth.tcl, as synth_run_speed gives the
# block. Arguments as for synth_unit.
synth_block_speed = $(SYNTH) --top $(1) -f $(2) $(addprefix -D ,$(3)) --sdc $(4) \
	--same-polarity --reset rst --effort high --goal speed --threads $(SYNTH_THREADS) \
	--dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
	--hints $(5) -o $(6) $(addprefix --lib ,$(7))

# Layout runs the stock OpenROAD-flow-scripts with the router in place of
# openroad, for every step and for the sign-off figures
PNR_EXE = $(shell command -v $(PNR))
pnr_version = $(PNR) -version

# Hold buffers that the timing repair reports having inserted, summed over
# the flow logs given, or "missing" if no log holds the report
pnr_hold_buffers = cat $(1) 2>/dev/null | awk '{ \
	if (match($$0, /Inserted [0-9]+ hold buffers/)) { split(substr($$0, RSTART, RLENGTH), word, " "); total += word[2]; found++ } } \
	END { print (found ? total : "missing") }'

# Equivalence of a routed netlist to the RTL. The reference is the RTL as
# word-level cells with the macros as boxes. The checker refuses inputs in its
# working folder and paths through links, so it runs in the real folder of
# the job with the inputs one folder below.
equiv_ref = $(SYNTH) ref --top $(1) -f $(2) $(addprefix -D ,$(3)) -o $(4) --findings $(4).findings \
	$(addprefix --lib ,$(5))
equiv_run = cd $(1) && $(EQUIV) --config $(2)

# Job file: folder-relative inputs, the top of both designs, the libraries,
# an optional wall budget in seconds (1,800 if not given) and an optional
# thread count, else EQUIV_THREADS if set. The checker takes the thread
# count only in the job file. Registers may move, and an x of the RTL is
# left free.
define equiv_job
printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(2)'" \
  "verilog_design2_top: '$(2)'" \
  "liberty_files: [$(subst $(space),$(comma) ,$(strip $(foreach lib,$(3),'$(lib)')))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk']" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(or $(4),1800)" \
  $(if $(or $(5),$(EQUIV_THREADS)),"threads: $(or $(5),$(EQUIV_THREADS))") \
  "report_json: report.json" \
  > $(1)
endef
empty :=
space := $(empty) $(empty)
comma := ,
equiv_version = $(EQUIV) --version

TOOLS_USED += $(PNR) $(EQUIV)
