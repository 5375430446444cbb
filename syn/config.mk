export PLATFORM    = asap7
export DESIGN_NAME ?= sr_router_3d
export DESIGN_NICKNAME = $(DESIGN_NAME)

SR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES = $(addprefix $(SR_ROOT)/,$(shell cat $(SR_ROOT)/rtl/sr_router.f)) \
                       $(SR_ROOT)/rtl/$(DESIGN_NAME).sv
export SDC_FILE      = $(SR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
