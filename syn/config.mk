export PLATFORM = asap7
export DESIGN_NAME = erd_gate
export DESIGN_NICKNAME = erd_gate_$(ERD_SIZE)

ERD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
ERD_SIZE ?= PNR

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
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
