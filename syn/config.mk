# ORFS design config of one unit (UNIT is the top, UNIT_FILES its sources)
BRM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export BRM_ROOT

export PLATFORM            = asap7
export DESIGN_NAME         = $(UNIT)
export DESIGN_NICKNAME     = $(UNIT)
export VERILOG_FILES       = $(addprefix $(BRM_ROOT)/,$(UNIT_FILES))
export VERILOG_INCLUDE_DIRS = $(BRM_ROOT)/rtl
export SDC_FILE            = $(BRM_ROOT)/syn/constraint.sdc

# Units behind the RAM wrapper get the macro views
ifneq ($(filter rtl/brm_ram_sp.v,$(UNIT_FILES)),)
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
endif

# Synthesis
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          ?= -noabc
export CORNER              = WC

# Layout is repaired and signed off at both corners
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave adders to the flow's Kogge-Stone carry map, because the platform's
# full-adder cells chain into a ripple carry.
export ADDER_MAP_FILE      =

# Floorplan and placement
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60

# Spy macros
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
