MODEL_SOURCE_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_MAKEFILE := $(lastword $(MAKEFILE_LIST))

MODEL_BUILD_DIR ?= build/model
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16

# DESIGN RUNS
# Each run names its source, the constants it overrides and, for a run that
# must find a known counterexample, the text of the error it must report.

MODEL_DESIGN_RUNS := order_protocol table_pipeline_cancel table_pipeline_replace

# The pipeline is checked in two runs with different event mixes, because
# all event kinds together do not finish within the time limit.
PIPELINE_CANCEL_EVENTS := DRAW_REPLACE=0 DRAW_REPLACE_ACK=0
PIPELINE_REPLACE_EVENTS := KEYS=2 DRAW_CANCEL=0 DRAW_VISIT=0
PIPELINE_FAULT_EVENTS := DRAW_CANCEL=0 DRAW_REPLACE=0 DRAW_REPLACE_ACK=0 DRAW_VISIT=0

$(MODEL_BUILD_DIR)/order_protocol.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/table_pipeline_cancel.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/table_pipeline_cancel.result: MODEL_SET := $(PIPELINE_CANCEL_EVENTS)
$(MODEL_BUILD_DIR)/table_pipeline_replace.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/table_pipeline_replace.result: MODEL_SET := $(PIPELINE_REPLACE_EVENTS)

# VARIANT RUNS

MODEL_VARIANT_RUNS := \
  protocol_cancel_rule_before \
  protocol_unexpected_counted \
  protocol_literal_replace \
  protocol_request_takes_fills \
  protocol_request_takes_fills_literal \
  protocol_key_reuse \
  protocol_key_reuse_exchange_rejects \
  pipeline_lookup_before_push \
  pipeline_forward_unlanded \
  pipeline_history_3 \
  pipeline_history_2 \
  pipeline_no_drop \
  pipeline_select_by_key \
  pipeline_checkpoint_own_image \
  pipeline_replace_pre_fill \
  pipeline_replace_ungated \
  pipeline_fill_live_release

$(MODEL_BUILD_DIR)/protocol_cancel_rule_before.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_cancel_rule_before.result: MODEL_SET := CANCEL_RULE_CHANGE=0
$(MODEL_BUILD_DIR)/protocol_cancel_rule_before.result: MODEL_EXPECT := report the entry does not expect

$(MODEL_BUILD_DIR)/protocol_unexpected_counted.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_unexpected_counted.result: MODEL_SET := UNEXPECTED_IS_ERROR=0

$(MODEL_BUILD_DIR)/protocol_literal_replace.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_literal_replace.result: MODEL_SET := REPLACE_TOTAL=0 CANCEL_RULE_CHANGE=1

$(MODEL_BUILD_DIR)/protocol_request_takes_fills.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_request_takes_fills.result: MODEL_SET := REQUEST_TAKES_FILLS=1 CANCEL_RULE_CHANGE=1

$(MODEL_BUILD_DIR)/protocol_request_takes_fills_literal.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_request_takes_fills_literal.result: MODEL_SET := REQUEST_TAKES_FILLS=1 REPLACE_TOTAL=0 CANCEL_RULE_CHANGE=1
$(MODEL_BUILD_DIR)/protocol_request_takes_fills_literal.result: MODEL_EXPECT := quantity never under-reserved

$(MODEL_BUILD_DIR)/protocol_key_reuse.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_key_reuse.result: MODEL_SET := KEY_REUSE=1 CANCEL_RULE_CHANGE=1 UNEXPECTED_IS_ERROR=0 CHANNEL_DEPTH=3
$(MODEL_BUILD_DIR)/protocol_key_reuse.result: MODEL_EXPECT := quantity never under-reserved

$(MODEL_BUILD_DIR)/protocol_key_reuse_exchange_rejects.result: MODEL_SOURCE := erd_order_protocol
$(MODEL_BUILD_DIR)/protocol_key_reuse_exchange_rejects.result: MODEL_SET := KEY_REUSE=2 CANCEL_RULE_CHANGE=1 UNEXPECTED_IS_ERROR=0 CHANNEL_DEPTH=3

PIPELINE_FAULT := round images differ from the serial machine
PIPELINE_STALE := L0 pre-image differs from the serial machine

$(MODEL_BUILD_DIR)/pipeline_lookup_before_push.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_lookup_before_push.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) LOOKUP_RULE=1
$(MODEL_BUILD_DIR)/pipeline_lookup_before_push.result: MODEL_EXPECT := $(PIPELINE_STALE)

$(MODEL_BUILD_DIR)/pipeline_forward_unlanded.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_forward_unlanded.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) FORWARD_RULE=1
$(MODEL_BUILD_DIR)/pipeline_forward_unlanded.result: MODEL_EXPECT := $(PIPELINE_STALE)

$(MODEL_BUILD_DIR)/pipeline_history_3.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_history_3.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) HISTORY_DEPTH=3

$(MODEL_BUILD_DIR)/pipeline_history_2.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_history_2.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) HISTORY_DEPTH=2
$(MODEL_BUILD_DIR)/pipeline_history_2.result: MODEL_EXPECT := $(PIPELINE_STALE)

$(MODEL_BUILD_DIR)/pipeline_no_drop.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_no_drop.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) DROP_RULE=1
$(MODEL_BUILD_DIR)/pipeline_no_drop.result: MODEL_EXPECT := drained array holds the serial state

$(MODEL_BUILD_DIR)/pipeline_select_by_key.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_select_by_key.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) SELECT_RULE=1
$(MODEL_BUILD_DIR)/pipeline_select_by_key.result: MODEL_EXPECT := $(PIPELINE_FAULT)

$(MODEL_BUILD_DIR)/pipeline_checkpoint_own_image.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_checkpoint_own_image.result: MODEL_SET := $(PIPELINE_FAULT_EVENTS) CHECKPOINT_RULE=1
$(MODEL_BUILD_DIR)/pipeline_checkpoint_own_image.result: MODEL_EXPECT := $(PIPELINE_FAULT)

$(MODEL_BUILD_DIR)/pipeline_replace_pre_fill.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_replace_pre_fill.result: MODEL_SET := $(PIPELINE_REPLACE_EVENTS) REPLACE_RULE=1
$(MODEL_BUILD_DIR)/pipeline_replace_pre_fill.result: MODEL_EXPECT := $(PIPELINE_FAULT)

$(MODEL_BUILD_DIR)/pipeline_replace_ungated.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_replace_ungated.result: MODEL_SET := $(PIPELINE_REPLACE_EVENTS) REPLACE_RULE=2
$(MODEL_BUILD_DIR)/pipeline_replace_ungated.result: MODEL_EXPECT := verdict differs from the serial machine

$(MODEL_BUILD_DIR)/pipeline_fill_live_release.result: MODEL_SOURCE := erd_table_pipeline
$(MODEL_BUILD_DIR)/pipeline_fill_live_release.result: MODEL_SET := $(PIPELINE_REPLACE_EVENTS) FILL_RULE=1
$(MODEL_BUILD_DIR)/pipeline_fill_live_release.result: MODEL_EXPECT := $(PIPELINE_FAULT)

# ONE RUN
# A run that must find a counterexample uses one thread, so the search is
# breadth first and always reports the same, shortest trace. The result file
# holds one verdict line and is written even when the run fails, so every run
# of the list gets its verdict.

.PHONY: model model-variants model-force
model-force:

$(MODEL_BUILD_DIR)/%.result: $(MODEL_SOURCE_DIR)/erd_order_protocol.m \
  $(MODEL_SOURCE_DIR)/erd_table_pipeline.m $(MODEL_MAKEFILE) model-force
	@mkdir -p $(MODEL_BUILD_DIR)
	@rm -f $@
	@run=$(MODEL_BUILD_DIR)/$*; \
	threads=$(if $(MODEL_EXPECT),1,$(MODEL_THREADS)); \
	verdict=""; \
	cp $(MODEL_SOURCE_DIR)/$(MODEL_SOURCE).m $$run.m || verdict="FAIL (no source)"; \
	for setting in $(MODEL_SET); do \
	  name=$${setting%%=*}; value=$${setting#*=}; \
	  grep -q "^  $$name: [0-9]*;" $$run.m || verdict="FAIL (no constant $$name)"; \
	  sed -i "s/^  $$name: [0-9]*;/  $$name: $$value;/" $$run.m; \
	done; \
	if [ -z "$$verdict" ]; then \
	  $(RUMUR) --quiet --colour off --threads $$threads --output $$run.c $$run.m \
	    > $$run.build.log 2>&1 || verdict="FAIL (rumur)"; \
	fi; \
	if [ -z "$$verdict" ]; then \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$run $$run.c -lpthread \
	    >> $$run.build.log 2>&1 || verdict="FAIL (compile)"; \
	fi; \
	if [ -z "$$verdict" ]; then \
	  start=$$(date +%s); \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) $$run > $$run.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states,.*/\1/p' $$run.log); \
	  if [ $$status -eq 124 ]; then \
	    verdict="FAIL (no result within $(MODEL_TIMEOUT) s)"; \
	  elif [ -z "$(MODEL_EXPECT)" ]; then \
	    if [ $$status -eq 0 ] && grep -q 'No error found' $$run.log; then \
	      verdict="pass, no error"; \
	    else \
	      verdict="FAIL, $$(grep -A2 'error trace for' $$run.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	    fi; \
	  elif [ $$status -ne 0 ] && grep -A2 'error trace for' $$run.log | grep -qF '$(MODEL_EXPECT)'; then \
	    verdict="pass, finds the expected $(MODEL_EXPECT)"; \
	  else \
	    verdict="FAIL, expected $(MODEL_EXPECT)"; \
	  fi; \
	  verdict="$$verdict ($$states states, $$seconds s, threads $$threads)"; \
	fi; \
	echo "$*: $$verdict" | tee $@

MODEL_CHECK_RESULTS = failed=0; \
	for result in $^; do \
	  grep -q ': pass' $$result || { echo "failed: $$result"; failed=1; }; \
	done; \
	exit $$failed

model: $(addprefix $(MODEL_BUILD_DIR)/,$(addsuffix .result,$(MODEL_DESIGN_RUNS)))
	@$(MODEL_CHECK_RESULTS)

model-variants: $(addprefix $(MODEL_BUILD_DIR)/,$(addsuffix .result,$(MODEL_VARIANT_RUNS)))
	@$(MODEL_CHECK_RESULTS)
