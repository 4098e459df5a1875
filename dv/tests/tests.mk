BUILD ?= build
JOBS ?= $(shell nproc)

TB_DIR := $(BUILD)/tb
TB_BIN := $(TB_DIR)/Verd_tb_top
TEST_LIST := dv/tests/test_list
RUN_ARGS := +verilator+rand+reset+2

RUNS_DIR := $(TB_DIR)/runs

# The test list runs once, on a build with line and cover-point coverage, and each passing run
# leaves its data in RUNS_DIR for dv/tests/coverage.mk.
COVERAGE_FLAGS := --coverage-line --coverage-user

# The top-level mutant rows of dv/mutants/run.sh build alike, so that this build fills the compiler
# cache for them. A one-line fault then recompiles only the C++ files it touches:
# - One C++ file per piece of the model.
# - No life pass, which takes most of the time that Verilator spends on the testbench.
# - No gate, DFG or localize pass, so that a one-line fault does not add or drop a member of the
#   model's class. Every object includes that header, and a change to it misses the whole cache.
# The tests are tasks of one initial block, which Verilator emits as one very large coroutine. It
# takes about ten minutes to compile with optimization and under a minute without, so it stays at
# -O0 while the design and the reference model compile at -O1 (dv/sim_objects.mk).
TB_BUILD := verilator --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -j $(JOBS) +define+ERD_SIZE_SMALL \
	-f rtl/erd_gate.f -f dv/models/models.f -f dv/tb/tb.f -Mdir $(TB_DIR) -o Verd_tb_top \
	$(COVERAGE_FLAGS) --output-groups 0 -fno-life -fno-life-post -fno-gate -fno-dfg -fno-localize \
	-MAKEFLAGS '-f $(CURDIR)/dv/sim_objects.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'

.PHONY: all

# Runs are spread over JOBS processes, longest bound first, and reported in list order. Each run
# passes its row's max_cycles to the watchdog as +TIMEOUT, and a row without a whole number there is
# not run and fails. A run passes only with its pass line and exit status 0. Lines marked known are
# reported and counted apart, and do not fail the target. A failed build fails every run.
all:
	@mkdir -p $(TB_DIR)
	@rm -rf $(RUNS_DIR)
	@mkdir -p $(RUNS_DIR)
	@if $(TB_BUILD) > $(TB_DIR)/build.log 2>&1; then built=1; \
	else built=0; echo "FAIL build (see $(TB_DIR)/build.log)"; fi; \
	rm -f $(TB_DIR)/*.status; \
	if [ $$built -eq 1 ]; then \
	  grep -v '^[[:space:]]*\(#\|$$\)' $(TEST_LIST) | \
	  awk '$$3 ~ /^[1-9][0-9]*$$/ {print $$1, $$2, $$3}' | sort -k 3,3nr | \
	  xargs -P $(JOBS) -n 3 sh -c '$(TB_BIN) +TEST=$$0 $(RUN_ARGS) +verilator+seed+$$1 +TIMEOUT=$$2 \
	    +verilator+coverage+file+$(RUNS_DIR)/$$0.$$1.dat \
	    > $(TB_DIR)/$$0.$$1.log 2>&1; echo $$? > $(TB_DIR)/$$0.$$1.status'; \
	fi; \
	pass=0; fail=0; known=0; \
	while read -r name seed bound mark rest; do \
	  case "$$name" in ''|'#'*) continue ;; esac; \
	  log=$(TB_DIR)/$$name.$$seed.log; \
	  reason="see $$log"; \
	  ok=0; \
	  case "$$bound" in ''|0*|*[!0-9]*) \
	    reason="no max_cycles in $(TEST_LIST)"; mark=unbounded ;; esac; \
	  if [ "$$mark" != unbounded ] && [ $$built -eq 1 ] && \
	     [ "$$(cat $(TB_DIR)/$$name.$$seed.status 2>/dev/null)" = 0 ] && \
	     grep -q "^TEST $$name PASSED" $$log; then ok=1; fi; \
	  if [ $$ok -eq 1 ]; then \
	    pass=$$((pass+1)); echo "PASS $$name $$seed" | tee $(RUNS_DIR)/$$name.$$seed.status; \
	    [ "$$mark" = known ] && echo "NOTE $$name $$seed is marked known but passes"; \
	  elif [ "$$mark" = known ]; then \
	    known=$$((known+1)); echo "KNOWN $$name $$seed ($$reason)"; \
	    echo "KNOWN $$name $$seed" > $(RUNS_DIR)/$$name.$$seed.status; \
	    rm -f $(RUNS_DIR)/$$name.$$seed.dat; \
	  else \
	    fail=$$((fail+1)); echo "FAIL $$name $$seed ($$reason)"; \
	    echo "FAIL $$name $$seed" > $(RUNS_DIR)/$$name.$$seed.status; \
	    rm -f $(RUNS_DIR)/$$name.$$seed.dat; \
	  fi; \
	done < $(TEST_LIST); \
	[ $$built -eq 1 ] || fail=$$((fail+1)); \
	echo "top: $$pass passed, $$fail failed"; \
	echo "top known failures: $$known, marked known in $(TEST_LIST) and listed in README.md"; \
	[ $$fail -eq 0 ]
