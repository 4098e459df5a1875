// Counterexamples of the table pipeline model, one test each. One account buys at 1 with a
// multiplier of 1, a long limit of 3 and a credit limit of 4, and every fill is executed at 2.
// K0 and K1 trade I0 and K2 trades I1, and all keys fold into one open-order set.
localparam int unsigned PIPELINE_ACCOUNT = 8;
localparam int unsigned PIPELINE_I0 = 40;
localparam int unsigned PIPELINE_I1 = 41;
localparam logic signed [PRICE_WIDTH-1:0] PIPELINE_FILL_PRICE = 40'sd2;

logic [63:0] pipeline_keys[5];
longint unsigned pipeline_start;

task automatic pipeline_begin();
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(PIPELINE_I0);
  round_instrument(PIPELINE_I1);
  round_account(PIPELINE_ACCOUNT, 48'd3, 96'd4);
  round_configure_end();
  foreach (pipeline_keys[index]) pipeline_keys[index] = round_id_in_set(ROUND_SESSION, 5);
  @(posedge clk);
  pipeline_start = round_window_at(8);
endtask

// Cycle of window W + n at the given phase, W being the first window of the trace.
function automatic longint unsigned pipeline_at(int unsigned window, int unsigned phase = 0);
  return round_slot(pipeline_start, window, phase);
endfunction

// A report at phase 0 and an order at the same or a later phase of one window.
function automatic int unsigned pipeline_late_phase();
  return $urandom_range(3);
endfunction

function automatic int pipeline_new(int unsigned key, logic [31:0] lots, int unsigned window,
                                    int unsigned phase = 0, int unsigned instrument = PIPELINE_I0);
  return round_new(
      PIPELINE_ACCOUNT,
      instrument,
      1'b0,
      pipeline_keys[key],
      lots,
      pipeline_at(
          window, phase
      ),
      40'sd1
  );
endfunction

function automatic int pipeline_fill(int unsigned key, logic [31:0] lots, int unsigned window,
                                     int unsigned phase = 0, logic [7:0] request = ORDER_NEW);
  return round_report(
      REPORT_PARTIAL_FILL,
      request,
      PIPELINE_ACCOUNT,
      PIPELINE_I0,
      pipeline_keys[key],
      lots,
      pipeline_at(
          window, phase
      ),
      PIPELINE_FILL_PRICE
  );
endfunction

// The serial result of the trace, held against the model and then read back from the gate.
task automatic pipeline_state(longint net, longint unsigned open_buy, logic [95:0] open_notional,
                              logic [95:0] executed, string what);
  longint model_net;
  longint unsigned model_buy;
  longint unsigned model_sell;
  logic [95:0] model_open;
  logic [95:0] model_executed;
  round_settle();
  void'(model.get_position(
      16'(PIPELINE_ACCOUNT), 16'(PIPELINE_I0), model_net, model_buy, model_sell
  ));
  model.get_account(16'(PIPELINE_ACCOUNT), model_open, model_executed);
  if (model_net != net || model_buy != open_buy || model_open != open_notional ||
      model_executed != executed)
    tb_error($sformatf(
             "%s: model has net %0d open buy %0d open %0d executed %0d, the trace gives %0d %0d %0d %0d",
             what,
             model_net,
             model_buy,
             model_open,
             model_executed,
             net,
             open_buy,
             open_notional,
             executed
             ));
  round_read_position(PIPELINE_ACCOUNT, PIPELINE_I0, what);
  round_read_account(PIPELINE_ACCOUNT, what);
  foreach (pipeline_keys[index]) round_read_order(ROUND_SESSION, pipeline_keys[index], what);
endtask

// C1: a duplicate two windows after the first order
task automatic test_pipeline_duplicate_after_one_idle();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  round_expect(pipeline_new(0, 32'd1, 2, $urandom_range(3)), REASON_DUPLICATE, "K0 again at W+2");
  pipeline_state(0, 1, 96'd1, 96'd0, "duplicate at W+2");
  round_finish();
endtask

// C2: a duplicate three windows after the first order, once the first has landed
task automatic test_pipeline_duplicate_after_two_idle();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  round_expect(pipeline_new(0, 32'd1, 3, $urandom_range(3)), REASON_DUPLICATE, "K0 again at W+3");
  pipeline_state(0, 1, 96'd1, 96'd0, "duplicate at W+3");
  round_finish();
endtask

// C3: a fill four windows later still finds K1, whose way was written in a busy window
task automatic test_pipeline_history_depth();
  int unknown_before;
  pipeline_begin();
  unknown_before = model.unknown_reports();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  round_expect(pipeline_new(1, 32'd1, 1, 0), REASON_NONE, "K1 ahead of the fill of K0");
  void'(pipeline_fill(0, 32'd1, 1, 1));
  round_expect(pipeline_new(0, 32'd1, 2, $urandom_range(3)), REASON_NONE, "K0 reused");
  void'(round_report(
      REPORT_FULL_FILL,
      ORDER_NEW,
      PIPELINE_ACCOUNT,
      PIPELINE_I0,
      pipeline_keys[1],
      32'd1,
      pipeline_at(
          4, $urandom_range(3)
      ),
      PIPELINE_FILL_PRICE
  ));
  pipeline_state(2, 1, 96'd1, 96'd4, "history depth");
  if (model.unknown_reports() != unknown_before)
    tb_error("history depth: the model counts the fill of K1 as unknown");
  round_finish();
endtask

// C4: a fill that closes K0 and a new K0 in one cycle, both kept once the history has aged
task automatic test_pipeline_fill_and_new_one_key();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  void'(pipeline_fill(0, 32'd1, 1, 0));
  round_expect(pipeline_new(0, 32'd1, 1, 0), REASON_NONE, "new K0 in the cycle of the fill");
  round_expect(pipeline_new(0, 32'd1, 8, $urandom_range(3)), REASON_DUPLICATE,
               "K0 again once the history has aged");
  round_expect(pipeline_new(1, 32'd2, 9, $urandom_range(3)), REASON_LONG_LIMIT,
               "K1 over the long limit");
  pipeline_state(1, 1, 96'd1, 96'd2, "fill and new on one key");
  round_finish();
endtask

// C5: K1 takes the way that the fill of K0 freed in the same round
task automatic test_pipeline_fill_frees_way();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  void'(pipeline_fill(0, 32'd1, 1, 0));
  round_expect(pipeline_new(1, 32'd1, 1, pipeline_late_phase()), REASON_NONE,
               "K1 beside the fill of K0");
  pipeline_state(1, 1, 96'd1, 96'd2, "fill frees a way");
  round_finish();
endtask

// C5 with a full set: K0 and three keys on I1 fill the set, and K1 beside the cancel ack of K0 is
// not rejected for a full set
task automatic test_pipeline_cancel_frees_way();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  for (int unsigned key = 2; key < 5; key++)
    round_expect(pipeline_new(key, 32'd1, key - 1, 0, PIPELINE_I1), REASON_NONE, "key on I1");
  void'(send_cancel(
      ROUND_SESSION,
      PIPELINE_ACCOUNT,
      PIPELINE_I0,
      1'b0,
      pipeline_keys[0],
      ANY_PHASE,
      pipeline_at(
          4)
  ));
  void'(round_report(
      REPORT_CANCEL_ACK,
      ORDER_CANCEL,
      PIPELINE_ACCOUNT,
      PIPELINE_I0,
      pipeline_keys[0],
      32'd0,
      pipeline_at(
          6, 0)
  ));
  round_expect(pipeline_new(1, 32'd1, 6, pipeline_late_phase()), REASON_NONE,
               "K1 into the way the cancel ack freed");
  pipeline_state(0, 1, 96'd4, 96'd0, "cancel ack frees a way of a full set");
  round_finish();
endtask

// C6: an order rejected beside the full fill it follows keeps the fill
task automatic test_pipeline_full_fill_rejected_new();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd2, 0), REASON_NONE, "K0 of 2");
  void'(pipeline_fill(0, 32'd2, 1, 0));
  round_expect(pipeline_new(0, 32'd1, 1, pipeline_late_phase()), REASON_CREDIT_LIMIT,
               "new K0 beside the full fill");
  pipeline_state(2, 0, 96'd0, 96'd4, "full fill and a rejected order");
  round_finish();
endtask

// C7: a replace after a fill of the same order is measured from the filled terms
task automatic test_pipeline_fill_replace_long_limit();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd2, 0), REASON_NONE, "K0 of 2");
  void'(pipeline_fill(0, 32'd1, 1, 0));
  round_expect(round_replace(
               PIPELINE_ACCOUNT,
               PIPELINE_I0,
               1'b0,
               pipeline_keys[0],
               32'd2,
               pipeline_at(
                   1, pipeline_late_phase()
               ),
               40'sd1
               ), REASON_NONE, "replace of K0 to 2 after a fill of 1");
  round_expect(pipeline_new(1, 32'd1, 2, $urandom_range(3)), REASON_LONG_LIMIT,
               "K1 one over the long limit");
  pipeline_state(1, 2, 96'd2, 96'd2, "fill then replace");
  round_finish();
endtask

// C8: a replace that adds nothing is not checked, though fills took the account over its limit
task automatic test_pipeline_replace_over_credit();
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  void'(pipeline_fill(0, 32'd1, 1, 0));
  round_expect(pipeline_new(0, 32'd2, 1, pipeline_late_phase()), REASON_NONE,
               "new K0 of 2 beside the fill");
  void'(pipeline_fill(0, 32'd1, 2, 0));
  round_expect(round_replace(
               PIPELINE_ACCOUNT,
               PIPELINE_I0,
               1'b0,
               pipeline_keys[0],
               32'd1,
               pipeline_at(
                   2, pipeline_late_phase()
               ),
               40'sd1
               ), REASON_NONE, "replace of K0 to 1 with credit used 5 of 4");
  pipeline_state(2, 1, 96'd1, 96'd4, "replace over the credit limit");
  round_finish();
endtask

// C9: a fill after a replace in the same round leaves the entry open until the answer
task automatic test_pipeline_replace_then_fill();
  int unknown_before;
  pipeline_begin();
  round_expect(pipeline_new(0, 32'd1, 0), REASON_NONE, "K0");
  round_expect(
      round_replace(
      PIPELINE_ACCOUNT, PIPELINE_I0, 1'b0, pipeline_keys[0], 32'd1, pipeline_at(1, 0), 40'sd1),
      REASON_NONE, "replace of K0 to 1");
  void'(pipeline_fill(0, 32'd1, 1, $urandom_range(3, 1), ORDER_REPLACE));
  pipeline_state(1, 1, 96'd1, 96'd2, "replace then fill");
  unknown_before = model.unknown_reports();
  void'(round_report(
      REPORT_ACK, ORDER_REPLACE, PIPELINE_ACCOUNT, PIPELINE_I0, pipeline_keys[0], 32'd0, 0, 40'sd1
  ));
  pipeline_state(1, 0, 96'd0, 96'd2, "ack of the replace with nothing live");
  if (model.unknown_reports() != unknown_before)
    tb_error("replace then fill: the answer to the replace found no order");
  round_finish();
endtask
