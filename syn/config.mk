# OpenROAD-flow-scripts settings for the layout of one unit on ASAP7
#
# The engine is past the cell count of a whole-block layout, so each unit is
# laid out alone from this one file and syn/adm.sdc:
#   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=$PWD/syn/config.mk UNIT=adm_sched

ADM_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= adm_sched

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export VERILOG_FILES = $(addprefix $(ADM_HOME)/,$(filter-out +%,$(shell cat $(ADM_HOME)/rtl/adm.f)))
export VERILOG_INCLUDE_DIRS = $(ADM_HOME)/rtl
export VERILOG_DEFINES = -DADM_ASAP7_MACROS
export VERILOG_TOP_PARAMS ?= $(UNIT_PARAMS)
export SDC_FILE = $(ADM_HOME)/syn/adm.sdc

# Register file macros behind adm_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100
export NUM_CORES ?= $(shell nproc)
