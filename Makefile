SHELL := /bin/bash
export TMPDIR := /tmp

BUILD ?= build
JOBS ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow

RTL_F := rtl/erd_gate.f
MODELS_F := dv/models/models.f
TB_F := dv/tb/tb.f
SIZES := SMALL PNR FULL
size_define = $(if $(filter FULL,$(1)),,+define+ERD_SIZE_$(1))
slang_define = $(if $(filter FULL,$(1)),,-D ERD_SIZE_$(1))

# The models compile at -O1 and their testbench processes at -O0 (dv/sim_objects.mk). Verilator's
# gate pass is off because it takes over two minutes on the open-order testbench. One C++ file per
# piece of the model lets make mutants take most of its objects from the cache.
VERILATOR_SIM := verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -j $(JOBS) --build-jobs $(JOBS) -fno-gate --output-groups 0 \
	-MAKEFLAGS '-f $(CURDIR)/dv/sim_objects.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'

# COMPILER CACHE
# Every Verilator build compiles through one ccache folder under BUILD, so the mutant baselines and
# rows find the objects of make test. Paths are taken relative to the build's top folder.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: ci static lint elab test header-test unit-test top-test synth pnr pnr-row model clean

# Lint, elaboration and the proofs mostly run on one core each, so make ci runs them beside the
# test builds, longest first. Coverage reads the runs of top-test. Verilator builds started under
# make share its job slots, so the slots are JOBS and not two.
ci:
	@$(MAKE) --no-print-directory -j $(JOBS) -O top-test unit-test static header-test formal
	@$(MAKE) --no-print-directory -j $(JOBS) -O coverage-report mutants

static:
	@$(MAKE) --no-print-directory -j $(JOBS) -O lint elab

# LINT
lint: $(addprefix lint-,$(SIZES))

lint-%:
	verilator --lint-only -Wall $(call size_define,$*) -f $(MODELS_F) -f $(RTL_F) --top-module erd_gate
	slang --top erd_gate $(call slang_define,$*) -f $(MODELS_F) -f $(RTL_F)

# ELABORATION
elab: $(addprefix elab-,SMALL FULL)

elab-%:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab_$*.log -p "read_verilog -sv -lib $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x256.sv ; \
	  read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib ; \
	  read_slang $(call slang_define,$*) $$(tr '\n' ' ' < $(RTL_F)) --top erd_gate ; \
	  hierarchy -check -top erd_gate ; proc ; opt_clean ; check -assert ; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr"
	@echo "elab $*: passed"

# TESTS
test: header-test unit-test top-test

header-test:
	python3 sw/check_header.py

# Builds take every job in turn and each run goes on in the background, longest run first.
UNITS := wrappers booth order_table exposure model
UNIT_ORDER := exposure booth order_table model wrappers

unit-test:
	@mkdir -p $(BUILD)/unit
	@rm -f $(BUILD)/unit/*.result
	@for unit in $(UNIT_ORDER); do \
	  list=dv/unit/$$unit.f; result=$(BUILD)/unit/$$unit.result; \
	  [ -f $$list ] || { echo "missing $$list" > $$result; continue; }; \
	  top=$$(grep -o 'erd_[a-z_]*_\(tb\|selftest\)' $$list | tail -1); \
	  if $(VERILATOR_SIM) +define+ERD_SIZE_SMALL -Mdir $(BUILD)/unit/$$unit -f $$list --top-module $$top \
	       > $(BUILD)/unit/$$unit.build.log 2>&1; then \
	    ( if $(BUILD)/unit/$$unit/V$$top +verilator+rand+reset+2 +verilator+seed+1 > $(BUILD)/unit/$$unit.log 2>&1 && \
	         grep -q ' 0 failed' $(BUILD)/unit/$$unit.log; then echo "PASS unit $$unit"; \
	      else echo "FAIL unit $$unit (see $(BUILD)/unit/$$unit*.log)"; fi > $$result ) & \
	  else echo "FAIL unit $$unit (see $(BUILD)/unit/$$unit*.log)" > $$result; fi; \
	done; \
	wait; \
	pass=0; fail=0; \
	for unit in $(UNITS); do \
	  cat $(BUILD)/unit/$$unit.result; \
	  if grep -q '^PASS' $(BUILD)/unit/$$unit.result; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "unit: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

top-test:
	@$(MAKE) --no-print-directory -f dv/tests/tests.mk BUILD=$(BUILD) JOBS=$(JOBS)

# COVERAGE
.PHONY: coverage coverage-report
# Reports the data of the top-level runs, so make ci runs the test list once for both.
coverage: top-test
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	@$(MAKE) --no-print-directory -f dv/tests/coverage.mk BUILD=$(BUILD)

# MUTANTS
# Each row builds on its own copy with one compile job, so JOBS rows run at a time. ROWS can name
# some rows of the table to run alone (make mutants ROWS="m07 m11").
.PHONY: mutants
mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh $(ROWS)

# OUTSIDE CI
synth:
	$(MAKE) -C syn synth FLOW_HOME=$(FLOW_HOME)

TOP ?= erd_gate

pnr:
	$(MAKE) -C syn pnr FLOW_HOME=$(FLOW_HOME) TOP=$(TOP)

pnr-row:
	$(MAKE) -C syn pnr-row FLOW_HOME=$(FLOW_HOME) TOP=$(TOP)

# Gate-level test of the layout-size netlist. NETLIST names an existing one, or the flow's synthesis
# at that size runs first.
.PHONY: gls
gls:
	@$(MAKE) --no-print-directory -f dv/gls/gls.mk BUILD=$(BUILD) JOBS=$(JOBS) FLOW_HOME=$(FLOW_HOME) \
	  NETLIST=$(NETLIST)

-include dv/murphi/model.mk
-include dv/formal/formal.mk

clean:
	rm -rf $(BUILD)
