BUILD ?= build
JOBS ?= 2
FLOW_HOME ?= /opt/orfs/flow

GLS_DIR := $(BUILD)/gls
CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELLS = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v

# The library's flops are UDP tables, which Verilator lowers to blocking writes in one clocked
# block per edge, so a flop can take the value that another flop has stored in the same edge. The
# Verilator build reads the flop models of dv/gls/cells in place of the sequential library, and
# fails if the netlist uses a sequential cell that has no model there. Icarus keeps the library.
SEQ_CELLS = $(wildcard $(CELL_DIR)/*SEQ_RVT*.v)
VERILATOR_CELLS = $(filter-out $(SEQ_CELLS),$(CELLS)) $(wildcard dv/gls/cells/*.v)

# NETLIST points at an existing netlist of the gate at ERD_SIZE_PNR. Without it, the flow's own
# synthesis at that size runs first in the build folder, or finds its netlist up to date.
FLOW_NETLIST := $(BUILD)/syn/results/asap7/erd_gate_PNR/base/1_2_yosys.v
GLS_NETLIST = $(if $(NETLIST),$(NETLIST),$(FLOW_NETLIST))

# Scoreboard tests on the netlist, as name:seed.
GLS_TESTS ?= smoke:1

# Parts of the target, in order. GLS_PARTS=reset runs the Icarus check alone, and runs takes the
# tests of GLS_TESTS on an existing scoreboard build.
GLS_PARTS ?= reset sim

# WATCHDOG BOUNDS
# A run's bound is its row's in dv/tests/test_list, which was set at the test size, plus what the
# larger tables add to the work that dv/gls/test_scale lists for the test: every init takes one
# cycle more per added instrument row, every walk that the test waits for one window more per added
# open-order set, and every read-back of the state tables reads the added position and account rows.
# A test that the list leaves out is taken to do one init and nothing else. The sizes are read from
# the package.
# The counts are read from the tests. A lap over sets that each hold k >= 2 markable entries counts
# as k + 4 walks, and a lap at a report load that leaves one window in n with an idle slot counts as
# n walks, because the walker launches one visit per idle slot. Putting one order or report in every
# open-order set counts as one walk, since the stream takes one window per set. A sweep that also
# reads every open-order row counts as the read-backs whose cycles cover it.
# A wait for a walk counts even where the walk had already ended at the test size: kill waits out
# the walk of its last kill pin case, the walk of account 5 and the walk of accounts 6 and 7. A wait
# for a walk to reach a set anywhere in the table counts as one walk (reset_mid_access, for its
# first gate cancel). walker_stall holds egress stalled through the lap of its second walk, and
# walk_write_passed leaves the windows after each WRITE idle for the lap that follows, so neither
# adds to its walks. Cycles that a test adds in proportion to the open-order sets count as the
# walks whose cycles cover them: state_read_traffic runs 600 cycles of traffic per 16 sets before
# its sweep and loads 126 more configuration rows of about 45 cycles at 4,096 entries, 11 walks in
# all.
pkg_value = $(shell awk -v block=$(1) -v name=$(2) '/^`(ifdef|elsif)/ {current = $$2; next} \
	/^`else/ {current = "FULL"; next} /^`endif/ {current = ""; next} \
	current == block && $$4 == name {sub(";", "", $$6); print $$6; exit}' rtl/erd_pkg.sv)
added = ($(call pkg_value,ERD_SIZE_PNR,$(1)) - $(call pkg_value,ERD_SIZE_SMALL,$(1)))

# A row read is two register writes, the READ command and one register read per data word. With the
# gate idle a register access takes three cycles, and the command at most 30, because its response
# comes by the end of the fifth window after the slot it takes.
GLS_REGISTER_CYCLES := 3
GLS_COMMAND_CYCLES := 30
GLS_POSITION_WORDS := 6
GLS_ACCOUNT_WORDS := 10
row_cycles = ((2 + $(1)) * $(GLS_REGISTER_CYCLES) + $(GLS_COMMAND_CYCLES))

GLS_INIT_ADDED = $(shell echo $$(( $(call added,INSTRUMENTS) )))
GLS_WALK_ADDED = $(shell echo $$(( $(call pkg_value,,PHASES) * $(call added,OPEN_SETS) )))
GLS_READ_BACK_ADDED = $(shell echo $$(( \
	$(call pkg_value,,WAYS) * $(call added,POSITION_SETS) * $(call row_cycles,$(GLS_POSITION_WORDS)) + \
	$(call added,ACCOUNTS) * $(call row_cycles,$(GLS_ACCOUNT_WORDS)) )))

# The cell models carry timing checks and path delays that a zero-delay run does not use, and the
# netlist leaves many bits of its wires unused, so lint and specify warnings are off.
GLS_VERILATOR := verilator --main --exe --timing --hierarchical -Wno-fatal -Wno-lint -Wno-style \
	-Wno-SPECIFYIGN --timescale 1ns/1ps --x-initial unique --x-assign unique -j $(JOBS) \
	+define+ERD_SIZE_PNR -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Verilating the whole netlist at once takes more memory than the machine has. Every module of at
# least GLS_HIER_CELLS cells, counting the smaller modules inside it, is verilated as a block of its
# own instead. The netlist is split into one file per module, under a plain name, and read as a
# library, because a block run that reads the whole netlist takes over 4 GB for parsing alone.
# Verilator runs the blocks one at a time, because its generated make file lists each block's
# outputs as separate targets that parallel jobs would build twice. dv/gls/build_blocks.sh compiles
# each block beside the verilation of the next.
GLS_HIER_CELLS ?= 10000

TIME := /usr/bin/time -v

.PHONY: all netlist flops sim runs reset

all: netlist
	@pass=0; fail=0; \
	for part in $(GLS_PARTS); do \
	  if $(MAKE) --no-print-directory -f dv/gls/gls.mk $$part; then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	done; \
	echo "gls: $$pass passed, $$fail failed"; [ $$fail -eq 0 ] && [ $$pass -gt 0 ]

netlist:
ifeq ($(NETLIST),)
	$(MAKE) -C syn synth-pnr FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(abspath $(BUILD))/syn
endif
	@[ -s "$(GLS_NETLIST)" ] || { echo "FAIL gls: no netlist at $(GLS_NETLIST)"; exit 1; }
	@grep -q '^module erd_gate[ (]' "$(GLS_NETLIST)" || \
	  { echo "FAIL gls: $(GLS_NETLIST) holds no module erd_gate"; exit 1; }
	@echo "gls netlist: $(GLS_NETLIST)"

# RESET FROM X
# Icarus keeps X, so a control output that reset does not set shows up here.
reset:
	@mkdir -p $(GLS_DIR)/reset
	@if $(TIME) iverilog -g2012 -DERD_SIZE_PNR -DERD_POWER_UP_X -o $(GLS_DIR)/reset/erd_gls_reset -s erd_gls_reset \
	      rtl/erd_pkg.sv -f dv/models/models.f $(GLS_NETLIST) $(CELLS) dv/gls/erd_gls_reset.sv \
	      > $(GLS_DIR)/reset/build.log 2>&1 && \
	    $(TIME) vvp -n $(GLS_DIR)/reset/erd_gls_reset > $(GLS_DIR)/reset/run.log 2>&1 && \
	    grep -q '^GLS RESET PASSED' $(GLS_DIR)/reset/run.log; then \
	  echo "PASS gls reset"; \
	else echo "FAIL gls reset (see $(GLS_DIR)/reset/*.log)"; exit 1; fi

# FLOP MODELS
# Chains of the flop models and the reset synchronizer must move one stage per edge. The library's
# own tables fail this check in Verilator.
flops:
	@mkdir -p $(GLS_DIR)/flops
	@if $(GLS_VERILATOR) --build dv/gls/erd_gls_flop_chain.sv $(VERILATOR_CELLS) \
	      --top-module erd_gls_flop_chain -Mdir $(GLS_DIR)/flops/obj > $(GLS_DIR)/flops/build.log 2>&1 && \
	    $(GLS_DIR)/flops/obj/Verd_gls_flop_chain +verilator+rand+reset+2 > $(GLS_DIR)/flops/run.log 2>&1 && \
	    grep -q '^GLS FLOPS PASSED' $(GLS_DIR)/flops/run.log; then \
	  echo "PASS gls flops"; \
	else echo "FAIL gls flops (see $(GLS_DIR)/flops/*.log)"; exit 1; fi

# SCOREBOARD TESTS
# The testbench and reference model are built at the netlist's size. The bound checkers look
# into RTL modules that the netlist no longer has, so their file list is left out.
sim: flops
	@mkdir -p $(GLS_DIR)/sim
	@sed '/checkers/d' dv/tb/tb.f > $(GLS_DIR)/sim/tb.f
	@grep -v '^[-+]' $(GLS_DIR)/sim/tb.f > $(GLS_DIR)/sim/top_only.txt
	@sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(SEQ_CELLS) | sort -u > $(GLS_DIR)/sim/seq_cells.txt
	@grep -oE '^ +[A-Za-z0-9_]+_ASAP7_75t_R ' $(GLS_NETLIST) | tr -d ' ' | sort -u | \
	  comm -12 - $(GLS_DIR)/sim/seq_cells.txt > $(GLS_DIR)/sim/seq_used.txt
	@missing=$$(for cell in $$(cat $(GLS_DIR)/sim/seq_used.txt); do \
	  [ -e dv/gls/cells/$$cell.v ] || echo $$cell; done); \
	if [ -n "$$missing" ]; then echo "FAIL gls cells: no model in dv/gls/cells for" $$missing; exit 1; fi
	@rm -rf $(GLS_DIR)/sim/netlist
	@if ! python3 dv/gls/hier_blocks.py --min-cells $(GLS_HIER_CELLS) --split $(GLS_DIR)/sim/netlist \
	      $(GLS_NETLIST) > $(GLS_DIR)/sim/blocks.vlt 2> $(GLS_DIR)/sim/blocks.log; then \
	  echo "FAIL gls blocks (see $(GLS_DIR)/sim/blocks.log)"; exit 1; fi
	@if ! $(TIME) dv/gls/build_blocks.sh $(GLS_DIR)/sim/obj $(JOBS) $(GLS_DIR)/sim/top_only.txt \
	      $(GLS_VERILATOR) --build-jobs 1 $(GLS_DIR)/sim/blocks.vlt rtl/erd_pkg.sv \
	      -y $(GLS_DIR)/sim/netlist +libext+.v $(VERILATOR_CELLS) -f dv/models/models.f -f $(GLS_DIR)/sim/tb.f \
	      -Mdir $(GLS_DIR)/sim/obj -o Verd_tb_top > $(GLS_DIR)/sim/build.log 2>&1; then \
	  echo "FAIL gls build (see $(GLS_DIR)/sim/build.log)"; exit 1; fi
	@$(MAKE) --no-print-directory -f dv/gls/gls.mk runs

runs:
	@[ -x $(GLS_DIR)/sim/obj/Verd_tb_top ] || { echo "FAIL gls runs (no build in $(GLS_DIR)/sim/obj)"; exit 1; }
	@init=$(GLS_INIT_ADDED); walk=$(GLS_WALK_ADDED); read_back=$(GLS_READ_BACK_ADDED); \
	if [ -z "$$init" ] || [ -z "$$walk" ] || [ -z "$$read_back" ]; then \
	  echo "FAIL gls runs (no sizes from rtl/erd_pkg.sv)"; exit 1; fi; \
	fail=0; \
	for run in $(GLS_TESTS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(GLS_DIR)/sim/$$name.$$seed.log; \
	  work=$$(awk -v name=$$name '$$1 == name {print $$2, $$3, $$4; found = 1} END {if (!found) print 1, 0, 0}' \
	    dv/gls/test_scale); \
	  bound=$$(awk -v name=$$name -v seed=$$seed -v work="$$work" -v init=$$init -v walk=$$walk \
	    -v read_back=$$read_back '$$1 == name && $$2 == seed && $$3 ~ /^[1-9][0-9]*$$/ \
	    {split(work, count, " "); print $$3 + count[1] * init + count[2] * walk + count[3] * read_back}' \
	    dv/tests/test_list); \
	  if [ -z "$$bound" ]; then fail=$$((fail+1)); echo "FAIL gls $$name $$seed (no bound in dv/tests/test_list)"; \
	  elif $(TIME) $(GLS_DIR)/sim/obj/Verd_tb_top +TEST=$$name +verilator+rand+reset+2 \
	       +verilator+seed+$$seed +TIMEOUT=$$bound > $$log 2>&1 && grep -q "^TEST $$name PASSED" $$log; then \
	    echo "PASS gls $$name $$seed (bound $$bound)"; \
	  else fail=$$((fail+1)); echo "FAIL gls $$name $$seed, bound $$bound (see $$log)"; fi; \
	done; \
	[ $$fail -eq 0 ]
