# OpenROAD-flow-scripts settings for the layout of one unit (UNIT) on ASAP7

ADM_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= adm_qual

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# File list and constraints per top, the engine's unless a top names its own
FILE_LIST ?= $(or $(FILE_LIST.$(UNIT)),rtl/adm.f)
CONSTRAINTS ?= $(or $(CONSTRAINTS.$(UNIT)),syn/adm.sdc)

export VERILOG_FILES = $(addprefix $(ADM_HOME)/,$(filter-out +%,$(shell cat $(ADM_HOME)/$(FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(ADM_HOME)/rtl
export VERILOG_DEFINES = -DADM_ASAP7_MACROS
export SDC_FILE = $(ADM_HOME)/$(CONSTRAINTS)

# Netlist from synthesis in place of the flow's own
ifneq ($(ADM_NETLIST),)
export SYNTH_NETLIST_FILES = $(ADM_NETLIST)
endif

# Register file macros behind adm_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = $(or $(MACRO_PLACE_HALO.$(UNIT)),2 2)
export GDS_ALLOW_EMPTY = fake.*

# The macro pins are short M4 stubs beside the M4 supply rails and the
# obstruction of the macro. Placed by the macro placer, off the routing grid,
# they left hundreds of M4 spacing faults at the pin edges, so these units
# place their macros in columns with every pin on a track.
MACRO_PLACE_HALO.adm_store = 10 10
MACRO_PLACE_HALO.adm_conflate = 10 10
MACRO_PLACEMENT_TCL.adm_store = $(ADM_HOME)/syn/macro_place.tcl
MACRO_PLACEMENT_TCL.adm_conflate = $(ADM_HOME)/syn/macro_place.tcl
ifneq ($(MACRO_PLACEMENT_TCL.$(UNIT)),)
export MACRO_PLACEMENT_TCL = $(MACRO_PLACEMENT_TCL.$(UNIT))
endif

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan per unit. The units with register file macros get a lower
# utilization because the macros and their halos take much of the core.
CORE_UTILIZATION.adm_store = 25
CORE_UTILIZATION.adm_conflate = 20
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION.$(UNIT)),45)
export PLACE_DENSITY ?= 0.60

# Timing repair at both corners, with some hold margin so that routing does
# not undo the hold repair after the clock tree. In adm_conflate the detailed
# routes to the write data pins of the register files take back more of it
# than elsewhere, so that unit repairs with a larger margin.
export TNS_END_PERCENT = 100
HOLD_SLACK_MARGIN.adm_conflate = 25
export HOLD_SLACK_MARGIN ?= $(or $(HOLD_SLACK_MARGIN.$(UNIT)),15)
export SETUP_SLACK_MARGIN ?= 0

# Per-corner slack, unrouted nets and router violations after the final
# extraction, for the pass criteria of make pnr
export POST_FINAL_REPORT_TCL = $(ADM_HOME)/syn/signoff.tcl

export NUM_CORES ?= 4

# Whole engine (adm_top)
#
# The seven store macros and the 21 conflate macros are placed in columns in
# regions of their own, the store at the left of the core and conflate at
# the right, so that each unit's logic can gather beside its macros. The
# hold margin is conflate's, because conflate's write data routes are here
# too. The crossing report names the unit instances of the top.
MACRO_PLACE_HALO.adm_top = 10 10
CORE_UTILIZATION.adm_top = 30
HOLD_SLACK_MARGIN.adm_top = 25
ifeq ($(UNIT),adm_top)
export MACRO_PLACEMENT_TCL = $(ADM_HOME)/syn/macro_place.tcl
export MACRO_COLUMN_REGIONS = u_store 0 20 u_conflate 64 100
export UNIT_INSTANCES = u_ingress u_sched u_store u_net_outright u_net_spread u_qual u_conflate u_csr
endif

# Risk gate, laid out whole
#
# The gate has 16 register file macros, eight for the slot table and eight
# for the reference prices. They go in columns with their pins on tracks, as
# in the engine's macro units, and its own report adds the gate's figures to
# the sign-off ones.
FILE_LIST.adm_risk_top = rtl/adm_risk.f
CONSTRAINTS.adm_risk_top = syn/adm_risk.sdc
MACRO_PLACE_HALO.adm_risk_top = 10 10
CORE_UTILIZATION.adm_risk_top = 40
ifeq ($(UNIT),adm_risk_top)
export MACRO_PLACEMENT_TCL = $(ADM_HOME)/syn/macro_place.tcl
export POST_FINAL_REPORT_TCL = $(ADM_HOME)/syn/risk_report.tcl
endif
