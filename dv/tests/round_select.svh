// ROUND TEST SELECTION
string ROUND_TESTS[$] = '{
    "back_to_back",
    "fill_replace_adjacent",
    "round_follow",
    "round_set_way",
    "round_reject_keeps_report",
    "round_fill_replace_credit",
    "round_fill_pending_replace",
    "pipeline_duplicate_after_one_idle",
    "pipeline_duplicate_after_two_idle",
    "pipeline_history_depth",
    "pipeline_fill_and_new_one_key",
    "pipeline_fill_frees_way",
    "pipeline_cancel_frees_way",
    "pipeline_full_fill_rejected_new",
    "pipeline_fill_replace_long_limit",
    "pipeline_replace_over_credit",
    "pipeline_replace_then_fill"
};

function automatic bit round_test_known(string name);
  foreach (SAME_ROUND_NAMES[index]) if (SAME_ROUND_NAMES[index] == name) return 1'b1;
  foreach (ROUND_TESTS[index]) if (ROUND_TESTS[index] == name) return 1'b1;
  return 1'b0;
endfunction

function automatic bit round_test_selected();
  string requested;
  if (!$value$plusargs("TEST=%s", requested)) return 1'b0;
  return round_test_known(requested);
endfunction

task automatic run_round_test();
  string requested;
  void'($value$plusargs("TEST=%s", requested));
  foreach (SAME_ROUND_NAMES[index])
    if (SAME_ROUND_NAMES[index] == requested) test_same_round(index);
  case (requested)
    "back_to_back": test_back_to_back();
    "fill_replace_adjacent": test_fill_replace_adjacent();
    "round_follow": test_round_follow();
    "round_set_way": test_round_set_way();
    "round_reject_keeps_report": test_round_reject_keeps_report();
    "round_fill_replace_credit": test_round_fill_replace_credit();
    "round_fill_pending_replace": test_round_fill_pending_replace();
    "pipeline_duplicate_after_one_idle": test_pipeline_duplicate_after_one_idle();
    "pipeline_duplicate_after_two_idle": test_pipeline_duplicate_after_two_idle();
    "pipeline_history_depth": test_pipeline_history_depth();
    "pipeline_fill_and_new_one_key": test_pipeline_fill_and_new_one_key();
    "pipeline_fill_frees_way": test_pipeline_fill_frees_way();
    "pipeline_cancel_frees_way": test_pipeline_cancel_frees_way();
    "pipeline_full_fill_rejected_new": test_pipeline_full_fill_rejected_new();
    "pipeline_fill_replace_long_limit": test_pipeline_fill_replace_long_limit();
    "pipeline_replace_over_credit": test_pipeline_replace_over_credit();
    "pipeline_replace_then_fill": test_pipeline_replace_then_fill();
    default: ;
  endcase
endtask
