// A report and an order of one account share a window, and orders of the windows after it must
// see both. K buys or sells 10 at 100, the report fills all of it at 120, and the order is a new 5
// at 100, so 1,700 of the 2,000 credit limit is used after both.
task automatic round_follow_case(int arrangement, int unsigned distance, int unsigned account,
                                 int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int order_tag;
  int report_tag;
  int tag;
  string what;

  sell = 1'($urandom);
  id   = round_fresh_id();
  what = $sformatf("%s, probe %0d windows later", round_arrangement_name(arrangement), distance);
  void'(round_new(account, instrument, sell, id, 32'd10));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  report_tag = round_report(REPORT_FULL_FILL, ORDER_NEW, account, instrument, id, 32'd10,
                            report_cycle, 40'sd120);
  order_tag = round_new(account, instrument, sell, round_fresh_id(), 32'd5, order_cycle);
  round_expect(order_tag, REASON_NONE, what);

  // 4 more would reach 2,100. Without the fill it would be 1,900, without the order 1,600.
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd4,
      round_slot(
          window_start, distance, $urandom_range(3))
  );
  round_expect(tag, REASON_CREDIT_LIMIT, {what, ", probe of 4"});
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd3,
      round_slot(
          window_start, distance + 1, $urandom_range(3))
  );
  round_expect(tag, REASON_NONE, {what, ", probe of 3"});
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_close_all();
endtask

task automatic test_round_follow();
  int unsigned instrument;
  int unsigned account;
  logic [63:0] filler_id;
  logic [63:0] first_id;
  logic [63:0] second_id;
  logic [63:0] third_id;
  longint unsigned window_start;
  bit sell;
  int tag;

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  for (int unsigned index = 0; index < 3 * 6; index++)
    round_account(8 + index, ROUND_NO_POSITION_LIMIT, 96'd2000);
  round_account(30, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_configure_end();

  // ONE WINDOW, THEN PROBES ONE TO SIX WINDOWS LATER
  for (int arrangement = 0; arrangement <= ROUND_TIE; arrangement++)
    for (int unsigned distance = 1; distance <= 6; distance++)
      round_follow_case(arrangement, distance, 8 + 6 * arrangement + distance - 1, instrument);

  // ORDERS OF ADJACENT WINDOWS WITH A REPORT FIRST IN EVERY WINDOW
  // Account 30 has a position limit of 10. K0 is a buy or sell of 10 on another instrument of the
  // account, filled by 1 in each window.
  account = 30;
  sell = 1'($urandom);
  filler_id = round_fresh_id();
  void'(round_new(account, 0, sell, filler_id, good_quantity(0, 10), 0, good_price(0)));
  first_id  = round_fresh_id();
  second_id = round_fresh_id();
  third_id  = round_fresh_id();
  round_quiet();
  @(posedge clk);
  window_start = round_window_at(8);
  for (int unsigned window = 0; window < 7; window++)
    void'(round_report(
        REPORT_PARTIAL_FILL,
        ORDER_NEW,
        account,
        0,
        filler_id,
        good_quantity(
            0, 1
        ),
        round_slot(
            window_start, window, 0
        ),
        good_price(
            0)
    ));

  // 6 uses the limit that 5 then needs
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd6,
      round_slot(
          window_start, 0, $urandom_range(3, 1))
  );
  round_expect(tag, REASON_NONE, "adjacent, first of two");
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd5,
      round_slot(
          window_start, 1, $urandom_range(3, 1))
  );
  round_expect(tag, round_reason(ROUND_POSITION_REASON, sell), "adjacent, second of two");

  // new then cancel
  tag = round_new(account, instrument, sell, first_id, 32'd1,
                  round_slot(window_start, 2, $urandom_range(3, 1)));
  round_expect(tag, REASON_NONE, "adjacent, new");
  tag = send_cancel(
      ROUND_SESSION,
      account,
      instrument,
      sell,
      first_id,
      ANY_PHASE,
      round_slot(
          window_start, 3, $urandom_range(3, 1))
  );
  round_expect(tag, REASON_NONE, "adjacent, cancel of the new order");

  // duplicate new
  tag = round_new(account, instrument, sell, second_id, 32'd1,
                  round_slot(window_start, 4, $urandom_range(3, 1)));
  round_expect(tag, REASON_NONE, "adjacent, new");
  tag = round_new(account, instrument, sell, second_id, 32'd1,
                  round_slot(window_start, 5, $urandom_range(3, 1)));
  round_expect(tag, REASON_DUPLICATE, "adjacent, duplicate new");

  // 3 more would reach 11
  tag = round_new(account, instrument, sell, third_id, 32'd3,
                  round_slot(window_start, 6, $urandom_range(3, 1)));
  round_expect(tag, round_reason(ROUND_POSITION_REASON, sell), "adjacent, new over the limit");
  round_wait_checks();
  round_quiet();

  // CONSECUTIVE FILLS OF ONE ORDER
  // An order of 2 takes the last of the limit and gets fills of 1 and 2 in adjacent windows. The
  // second overfills and closes it, so a fill and a cancel in the window after find nothing.
  @(posedge clk);
  window_start = round_window_at(8);
  tag = round_new(account, instrument, sell, third_id, 32'd2, round_slot(window_start, 0, 1));
  round_expect(tag, REASON_NONE, "consecutive fills, new");
  void'(round_report(
      REPORT_PARTIAL_FILL,
      ORDER_NEW,
      account,
      instrument,
      third_id,
      32'd1,
      round_slot(
          window_start, 1, 0)
  ));
  void'(round_report(
      REPORT_PARTIAL_FILL,
      ORDER_NEW,
      account,
      instrument,
      third_id,
      32'd2,
      round_slot(
          window_start, 2, 0)
  ));
  void'(round_report(
      REPORT_PARTIAL_FILL,
      ORDER_NEW,
      account,
      instrument,
      third_id,
      32'd1,
      round_slot(
          window_start, 3, 0)
  ));
  tag = send_cancel(ROUND_SESSION, account, instrument, sell, third_id, ANY_PHASE,
                    round_slot(window_start, 3, 1));
  round_expect(tag, REASON_UNKNOWN_ORDER, "consecutive fills, cancel after the closing fill");
  round_settle();
  round_read_position(account, instrument, "consecutive fills");
  round_read_position(account, 0, "consecutive fills");
  round_read_account(account, "consecutive fills");
  if (model.overfills() != 1)
    tb_error($sformatf("%0d overfills in the model, the case makes one", model.overfills()));

  round_finish();
endtask
