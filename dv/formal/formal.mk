FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
FORMAL_TIMEOUT ?= 600

.PHONY: formal

# FORMAL
# Every task of every .sby file is one proof, and JOBS proofs run at a time, each on one core. A
# proof passes only when sby exits with 0 and its status file reads PASS, so UNKNOWN (induction did
# not close), TIMEOUT and ERROR all fail. Results are reported in list order.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@names=; \
	for job in $(FORMAL_JOBS); do \
	  file=$(FORMAL_DIR)/$$job.sby; \
	  tasks=$$(sby --dumptasks $$file) || \
	    { names="$$names $$job"; echo "FAIL formal $$job (no task list)" > $(FORMAL_BUILD)/$$job.result; continue; }; \
	  for task in $${tasks:-.}; do \
	    if [ "$$task" = . ]; then name=$$job; task=; else name=$${job}_$$task; fi; \
	    names="$$names $$name"; \
	    while [ $$(jobs -pr | wc -l) -ge $(JOBS) ]; do wait -n || true; done; \
	    ( start=$$(date +%s); \
	      if TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_BUILD)/$$name $$file $$task \
	           > $(FORMAL_BUILD)/$$name.log 2>&1 && \
	         [ "$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$name/status 2>/dev/null)" = PASS ]; then \
	        echo "PASS formal $$name ($$(( $$(date +%s) - start )) s)"; \
	      else \
	        echo "FAIL formal $$name (see $(FORMAL_BUILD)/$$name.log)"; \
	      fi > $(FORMAL_BUILD)/$$name.result ) & \
	  done; \
	done; \
	wait; \
	pass=0; fail=0; \
	for name in $$names; do \
	  cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo "FAIL formal $$name (no result)"; \
	  if grep -q '^PASS' $(FORMAL_BUILD)/$$name.result 2>/dev/null; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	[ $$((pass+fail)) -gt 0 ] || { fail=1; echo "FAIL formal (no proofs found)"; }; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
