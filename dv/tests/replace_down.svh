// A replace down must keep the larger reservation until the exchange answers it.
task automatic test_replace_down();
  account_row_t account;
  logic [63:0] first_id;
  int unsigned long_rejects;
  logic [31:0] lot;
  int unsigned unknown_before;

  start_gate();
  start_of_day(16, 8, 4);
  set_enable(1'b0);
  lot = good_quantity(2, 1);
  account = make_account(3'd1);
  account.long_limit = 48'(10 * lot);
  account.short_limit = 48'(10 * lot);
  load_account(4, account);
  commit_and_drain();
  set_enable(1'b1);

  // BUY 10 LOTS UP TO THE LIMIT, REPLACE DOWN TO 1 LOT, THEN A NEW BUY OF 9 LOTS
  first_id = 64'd12000;
  void'(send_new(1, 4, 2, 1'b0, first_id, good_price(2), 10 * lot));
  wait_sources_idle();
  void'(send_answer(REPORT_ACK, ORDER_NEW, 1, 4, 2, first_id));
  void'(send_replace(1, 4, 2, 1'b0, first_id, good_price(2), lot));
  wait_sources_idle();
  long_rejects = model.reason_count(REASON_LONG_LIMIT);
  void'(send_new(1, 4, 2, 1'b0, 64'd12001, good_price(2), 9 * lot));
  wait_sources_idle();
  wait_cycles(VERDICT_LATENCY + PHASES);
  if (model.reason_count(REASON_LONG_LIMIT) != long_rejects + 1)
    tb_error("new buy beside a pending replace down was not rejected for the long limit");

  // FILL OF THE ORIGINAL TERMS, THEN THE EXCHANGE REJECTS THE REPLACE
  unknown_before = model.unknown_reports();
  void'(send_fill(1, 4, 2, first_id, good_price(2), lot));
  wait_sources_idle();
  void'(send_answer(REPORT_REJECT, ORDER_REPLACE, 1, 4, 2, first_id, good_price(2), 9 * lot));
  wait_sources_idle();
  void'(send_fill(1, 4, 2, first_id, good_price(2), 9 * lot));
  wait_sources_idle();
  if (model.unknown_reports() != unknown_before)
    tb_error("a report of the working order was unknown");

  drain();
  final_checks();
endtask
