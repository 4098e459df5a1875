FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
FORMAL_TIMEOUT ?= 600

.PHONY: formal

# FORMAL
# Every task of every .sby file is one proof. A proof passes only when sby exits with 0 and its
# status file reads PASS, so UNKNOWN (induction did not close), TIMEOUT and ERROR all fail.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for job in $(FORMAL_JOBS); do \
	  file=$(FORMAL_DIR)/$$job.sby; \
	  tasks=$$(sby --dumptasks $$file) || { fail=$$((fail+1)); echo "FAIL formal $$job (no task list)"; continue; }; \
	  for task in $${tasks:-.}; do \
	    if [ "$$task" = . ]; then name=$$job; task=; else name=$${job}_$$task; fi; \
	    start=$$(date +%s); \
	    if TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$$name $$file $$task \
	         > $(FORMAL_BUILD)/$$name.log 2>&1 && \
	       [ "$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$name/status 2>/dev/null)" = PASS ]; then \
	      pass=$$((pass+1)); echo "PASS formal $$name ($$(( $$(date +%s) - start )) s)"; \
	    else \
	      fail=$$((fail+1)); echo "FAIL formal $$name (see $(FORMAL_BUILD)/$$name.log)"; \
	    fi; \
	  done; \
	done; \
	[ $$((pass+fail)) -gt 0 ] || { fail=1; echo "FAIL formal (no proofs found)"; }; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
