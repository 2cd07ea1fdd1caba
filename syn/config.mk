# ORFS design config for one unit: UNIT names the top, UNIT_FILES its sources
BRM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export VERILOG_FILES       = $(addprefix $(BRM_ROOT)/,$(UNIT_FILES))
export VERILOG_INCLUDE_DIRS = $(BRM_ROOT)/rtl
export SDC_FILE            = $(BRM_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          ?= -noabc
export CORNER              = WC

# Leave adders to the flow's Kogge-Stone carry map, because the platform's
# full-adder cells chain into a ripple carry.
export ADDER_MAP_FILE      =

# Floorplan and placement
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
