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

# Worst setup slack per kept unit from the endpoint report. An endpoint named
# without a hierarchy separator sits in the top itself.
synth_unit_slack = awk '/^Endpoint /{ \
	name = $$2; unit = (index(name, "/") ? substr(name, 1, index(name, "/") - 1) : "(top)"); \
	slack = $$4 + 0; \
	if (!(unit in worst) || slack < worst[unit]) worst[unit] = slack } \
	END { for (unit in worst) printf "%-28s %10.1f\n", unit, worst[unit] }' $(1) | sort

# Layout and equivalence are run by later targets
pnr_version = $(PNR) -version
equiv_version = $(EQUIV) --version
