SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

FLOW_HOME ?= /opt/orfs/flow
WORK_HOME ?= $(CURDIR)/../build/syn
ERD_ROOT := $(abspath $(CURDIR)/..)

# Other builds share the machine, so the flow gets at most four threads.
NUM_CORES ?= $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))

FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
	NUM_CORES=$(NUM_CORES) WORK_HOME=$(WORK_HOME)
flow_value = $(shell $(FLOW) ERD_SIZE=$(1) print-$(2) | sed -n 's/^$(2): //p')
flow_results = $(WORK_HOME)/results/asap7/erd_gate_$(1)/base

.PHONY: synth synth-timing synth-pnr pnr pnr-row unit-timing

# FULL SIZE
synth:
	$(FLOW) ERD_SIZE=FULL synth
	$(MAKE) --no-print-directory synth-timing SIZE=FULL

SIZE ?= FULL
synth-timing:
	@mkdir -p $(WORK_HOME)/reports
	NETLIST=$(call flow_results,$(SIZE))/1_2_yosys.v TOP=erd_gate SDC_FILE=$(CURDIR)/constraint.sdc \
	  LIBERTY_FILES="$(call flow_value,$(SIZE),WC_LIB_FILES)" \
	  sta -no_init -no_splash -threads $(NUM_CORES) -exit $(CURDIR)/report_timing.tcl \
	  | tee $(WORK_HOME)/reports/erd_gate_$(SIZE)_timing.rpt

# LAYOUT
# The gate and each unit are laid out from one config and SDC, each under its own flow nickname.
TOP ?= erd_gate

pnr:
	$(FLOW) ERD_SIZE=PNR ERD_TOP=$(TOP)

pnr-row:
	python3 layout_row.py --header --work $(WORK_HOME) $(TOP)_PNR

# The netlist of the gate-level test is the layout's own synthesis.
synth-pnr:
	$(FLOW) ERD_SIZE=PNR synth

# UNIT ESTIMATES
# Each unit is mapped alone with an ideal clock, at the test size unless UNIT_SIZE says otherwise.
UNIT_SIZE ?= SMALL
UNITS := erd_exposure erd_order_table erd_check_eval erd_notional_mul erd_token_buckets erd_ref_tables \
	erd_ref_price erd_ingress erd_regs
UNIT_HOME := $(WORK_HOME)/units/$(UNIT_SIZE)
UNIT_LIBS = $(call flow_value,SMALL,WC_NLDM_LIB_FILES)
MACRO_LIBS = $(call flow_value,SMALL,ADDITIONAL_LIBS)
DONT_USE = $(foreach cell,$(call flow_value,SMALL,DONT_USE_CELLS),-dont_use $(cell))

# One unit mapped with an ideal clock: $(call unit_synth,folder,unit,read_slang options,commands
# before synth,netlist). The port budgets map with the combinational tops kept as modules.
UNIT_CLOCK_PERIOD := 2353

define unit_synth
@mkdir -p $(1)
printf 'set_driving_cell %s\nset_load %s\n' $(call flow_value,SMALL,ABC_DRIVER_CELL) \
  $(call flow_value,SMALL,ABC_LOAD_IN_FF) > $(1)/abc.constr
cd $(ERD_ROOT) && TMPDIR=/tmp yosys -q -l $(1)/synth.log -p " \
  read_liberty -lib $(UNIT_LIBS) $(MACRO_LIBS) ; \
  read_slang -D SYNTHESIS $(if $(filter FULL,$(UNIT_SIZE)),,-D ERD_SIZE_$(UNIT_SIZE)) --ignore-assertions $(3) --top $(2) $$(tr '\n' ' ' < rtl/erd_gate.f) ; \
  setattr -unset init ; \
  hierarchy -check -top $(2) ; \
  $(4) \
  synth -flatten -noabc -top $(2) ; \
  rename -wire -suffix _reg t:\$$_*DFF* ; \
  dfflibmap $(addprefix -liberty ,$(UNIT_LIBS)) $(DONT_USE) ; \
  opt ; \
  abc -D $(UNIT_CLOCK_PERIOD) -constr $(1)/abc.constr $(addprefix -liberty ,$(UNIT_LIBS)) $(DONT_USE) ; \
  opt_clean -purge ; \
  tee -o $(1)/stat.txt stat $(addprefix -liberty ,$(UNIT_LIBS) $(MACRO_LIBS)) ; \
  write_verilog -noattr -noexpr $(5)"
endef

unit-timing: $(addprefix unit-timing-,$(UNITS))

unit-timing-%:
	$(call unit_synth,$(UNIT_HOME)/$*,$*,,,$(UNIT_HOME)/$*/netlist.v)
	NETLIST=$(UNIT_HOME)/$*/netlist.v TOP=$* CLOCK_PERIOD=$(UNIT_CLOCK_PERIOD) \
	  LIBERTY_FILES="$(UNIT_LIBS) $(MACRO_LIBS)" \
	  sta -no_init -no_splash -exit $(CURDIR)/report_timing.tcl | tee $(UNIT_HOME)/$*/timing.rpt

# One combinational top mapped as in unit-timing and timed with the layout's constraints, which read
# its port budget from budget/.
budget-timing-%:
	SDC_FILE=$(CURDIR)/constraint.sdc ERD_PORT_BUDGET=$(CURDIR)/budget/$*.sdc \
	  $(MAKE) --no-print-directory unit-timing-$*

# PORT BUDGETS
# A combinational layout top has no flops, so its port delays are taken from the flops that drive
# and sample it in its unit. The unit is mapped as in unit-timing with those tops kept as modules,
# and port_budget.tcl writes one SDC fragment per top into budget/.
BUDGET_TOPS_erd_order_table := erd_order_apply erd_order_reduce erd_order_resolve erd_order_images
BUDGET_TOPS_erd_exposure := erd_position_check erd_credit_check erd_exposure_update \
	erd_exposure_figures erd_bucket_update

# The exposure flags reach the decision flops of erd_check_eval through its logic, so that unit is
# mapped too. The flags path is split once, and the split becomes their output delay here and their
# input delay in budget/erd_check_eval.sdc.
BUDGET_LOADS_erd_exposure := erd_check_eval expo_eval_flags_l3

.PHONY: port-budget

port-budget: port-budget-erd_order_table port-budget-erd_exposure

port-budget-%: $(UNIT_HOME)/%_budget/netlist.v
	$(if $(BUDGET_LOADS_$*),$(MAKE) --no-print-directory unit-timing-$(firstword $(BUDGET_LOADS_$*)))
	$(if $(BUDGET_LOADS_$*),NETLIST=$(UNIT_HOME)/$(firstword $(BUDGET_LOADS_$*))/netlist.v \
	  TOP=$(firstword $(BUDGET_LOADS_$*)) CLOCK_PERIOD=$(UNIT_CLOCK_PERIOD) LOAD_PORTS="$(wordlist 2,99,$(BUDGET_LOADS_$*))" \
	  LOAD_FILE=$(UNIT_HOME)/$*_budget/loads.txt LIBERTY_FILES="$(UNIT_LIBS) $(MACRO_LIBS)" \
	  sta -no_init -no_splash -exit $(CURDIR)/port_load.tcl)
	$(if $(BUDGET_LOADS_$*),LOAD_FILE=$(UNIT_HOME)/$*_budget/loads.txt) \
	  NETLIST=$< TOP=$* CLOCK_PERIOD=$(UNIT_CLOCK_PERIOD) BUDGET_TOPS="$(BUDGET_TOPS_$*)" \
	  BUDGET_DIR=$(CURDIR)/budget LIBERTY_FILES="$(UNIT_LIBS) $(MACRO_LIBS)" \
	  BUDGET_SOURCE="make -C syn port-budget-$* UNIT_SIZE=$(UNIT_SIZE)" \
	  BUDGET_COMMIT=$$(git -C $(ERD_ROOT) rev-parse --short HEAD) \
	  sta -no_init -no_splash -exit $(CURDIR)/port_budget.tcl | tee $(UNIT_HOME)/$*_budget/budget.rpt

# The netlist would otherwise be removed as an intermediate file when the timing step fails.
.PRECIOUS: $(UNIT_HOME)/%_budget/netlist.v
$(UNIT_HOME)/%_budget/netlist.v: $(addprefix $(ERD_ROOT)/,$(shell cat $(ERD_ROOT)/rtl/erd_gate.f))
	$(call unit_synth,$(UNIT_HOME)/$*_budget,$*,--keep-hierarchy,$(foreach top,$(BUDGET_TOPS_$*),select -assert-min 1 $(top)\$$* ; setattr -mod -set keep_hierarchy 1 $(top)\$$* ;),$@)
