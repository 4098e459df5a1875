export PLATFORM = asap7

ERD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ERD_SIZE ?= PNR
ERD_TOP ?= erd_gate

export DESIGN_NAME = $(ERD_TOP)
export DESIGN_NICKNAME = $(ERD_TOP)_$(ERD_SIZE)

export VERILOG_FILES = $(addprefix $(ERD_ROOT)/,$(shell cat $(ERD_ROOT)/rtl/erd_gate.f))
export VERILOG_DEFINES = $(if $(filter FULL,$(ERD_SIZE)),,-DERD_SIZE_$(ERD_SIZE))
export SDC_FILE = $(ERD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# A 2 um halo left a 1.1 um channel beside the macros that the power grid could not strap on M2.
export MACRO_PLACE_HALO = 10 10
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45

# UNIT TOPS
# A unit or sub-module has thousands of port bits for few cells, which would not fit on the edge of
# a die at the gate's utilization. Its pins may take every track, and its die is sized at 20%, or
# lower where its port bits would otherwise take over half of the edge tracks.
ifneq ($(ERD_TOP),erd_gate)
export CORE_UTILIZATION = $(or $(UTILIZATION_$(ERD_TOP)),20)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

UTILIZATION_erd_regs = 15
UTILIZATION_erd_check_eval = 10
UTILIZATION_erd_order_reduce = 13
UTILIZATION_erd_order_resolve = 10
UTILIZATION_erd_order_apply = 7
UTILIZATION_erd_order_images = 6
UTILIZATION_erd_exposure_update = 2

# PORT BUDGETS
# A combinational top takes its port delays from the flops around it in its unit (make -C syn
# port-budget). erd_check_eval takes the input delay of expo_eval_flags_l3 from the same run of
# erd_exposure, so both layouts split that path at one point. The clock stays at 2,353 ps.
BUDGET_TOPS := erd_order_apply erd_order_reduce erd_order_resolve erd_order_images \
	erd_position_check erd_credit_check erd_exposure_update erd_exposure_figures erd_bucket_update \
	erd_check_eval
ifneq ($(filter $(ERD_TOP),$(BUDGET_TOPS)),)
export ERD_PORT_BUDGET = $(ERD_ROOT)/syn/budget/$(ERD_TOP).sdc
endif

# FLOW HOOKS
# OpenSTA checks recovery and removal unless told otherwise, so only the steps before placement,
# where the synchronized reset is still one unbuffered net, turn them off.
$(foreach step,SYNTH FLOORPLAN MACRO_PLACE TAPCELL PDN,\
  $(eval export PRE_$(step)_TCL = $(ERD_ROOT)/syn/data_pins_only.tcl))
$(foreach step,FLOORPLAN DETAIL_PLACE CTS GLOBAL_ROUTE FINAL_REPORT,\
  $(eval export POST_$(step)_TCL = $(ERD_ROOT)/syn/corner_slack.tcl))
export POST_DETAIL_ROUTE_TCL = $(ERD_ROOT)/syn/unrouted_nets.tcl
