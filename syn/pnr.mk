# ORFS layout config: the synthesis config plus both corners
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Spy macros
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
