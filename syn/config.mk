export PLATFORM    = asap7
export DESIGN_NAME ?= sr_router_3d
export DESIGN_NICKNAME = $(DESIGN_NAME)

SR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Build top, either a router build in rtl/ or a layout unit wrapper in syn/
SR_TOP_FILE := $(firstword $(wildcard $(SR_ROOT)/syn/$(DESIGN_NAME).sv) \
                           $(SR_ROOT)/rtl/$(DESIGN_NAME).sv)

export VERILOG_FILES = $(addprefix $(SR_ROOT)/,$(shell cat $(SR_ROOT)/rtl/sr_router.f)) \
                       $(SR_TOP_FILE)
export SDC_FILE      = $(SR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Units with many ports for their logic get a larger die, so the pins fit
# on its edge
SR_UTILIZATION_sr_pnr_crossbar     = 30
SR_UTILIZATION_sr_pnr_label_engine = 30
SR_UTILIZATION_sr_pnr_reconfig     = 35
SR_UTILIZATION_sr_pnr_vc_alloc     = 40

export CORE_UTILIZATION = $(or $(SR_UTILIZATION_$(DESIGN_NAME)),50)
export PLACE_DENSITY    = 0.60

# Hold is repaired to 25 ps, because the BC hold slack of the unit outputs
# comes out up to 18 ps lower after detailed routing than the global route
# estimate the repair works from. The reconfiguration controller lost 25 ps
# on its register-to-status outputs, so it is repaired to 40 ps.
SR_HOLD_MARGIN_sr_pnr_reconfig = 40

export HOLD_SLACK_MARGIN = $(or $(SR_HOLD_MARGIN_$(DESIGN_NAME)),25)

# Reset timed from the clock tree step on, and the worst paths per corner
# for make pnr-report
export PRE_CTS_TCL           = $(SR_ROOT)/syn/pnr_reset.tcl
export POST_FINAL_REPORT_TCL = $(SR_ROOT)/syn/pnr_corners.tcl
