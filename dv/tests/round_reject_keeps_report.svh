// A rejected event of a round must leave the change of the other event of that round in place.
// K buys or sells 1,000 at 100 (100,000) on an account with a credit limit of 150,000.
localparam logic [NOTIONAL_WIDTH-1:0] REJECT_KEEPS_CREDIT = 96'd150_000;

localparam int REJECT_KEEPS_CREDIT_LIMIT = 0;  // a new 600, over the credit limit
localparam int REJECT_KEEPS_POSITION_LIMIT = 1;  // a new 600, over a position limit of 1,500
localparam int REJECT_KEEPS_UNKNOWN = 2;  // a cancel of an unknown order
localparam int REJECT_KEEPS_DUPLICATE = 3;  // a new order with the id of another open order
localparam int REJECT_KEEPS_STATIC = 4;  // a new order with a zero quantity
localparam int REJECT_KEEPS_KINDS = 5;
localparam int unsigned REJECT_KEEPS_HOLDER = 63;

// Full fill of K at 110 beside a rejected order. Whatever the order, the account then uses
// 110,000, so a new 450 (155,000) is refused and a new 400 (150,000) accepted in the next windows.
// Without the fill they would see 100,000 and accept both.
task automatic reject_keeps_fill(int kind, int arrangement, int unsigned account,
                                 int unsigned instrument);
  logic [63:0] id;
  logic [63:0] other_id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  logic [7:0] reason;
  int order_tag;
  int report_tag;
  int tag;
  string what;

  sell = 1'($urandom);
  id = round_fresh_id();
  other_id = round_fresh_id();
  what = $sformatf("full fill beside rejected order %0d, %s", kind,
                   round_arrangement_name(arrangement));
  void'(round_new(account, instrument, sell, id, 32'd1000));
  // The duplicate's key is open on an account of its own, so it adds nothing here.
  if (kind == REJECT_KEEPS_DUPLICATE)
    void'(round_new(REJECT_KEEPS_HOLDER, instrument, sell, other_id, 32'd1));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  // The finding's own case has the order two cycles after the report.
  if (arrangement == ROUND_REPORT_FIRST && kind == REJECT_KEEPS_CREDIT_LIMIT) begin
    report_cycle = window_start;
    order_cycle  = window_start + 2;
  end
  report_tag = round_report(REPORT_FULL_FILL, ORDER_NEW, account, instrument, id, 32'd1000,
                            report_cycle, 40'sd110);
  case (kind)
    REJECT_KEEPS_CREDIT_LIMIT, REJECT_KEEPS_POSITION_LIMIT: begin
      order_tag = round_new(account, instrument, sell, round_fresh_id(), 32'd600, order_cycle);
      reason = kind == REJECT_KEEPS_CREDIT_LIMIT ? REASON_CREDIT_LIMIT :
          round_reason(ROUND_POSITION_REASON, sell);
    end
    REJECT_KEEPS_UNKNOWN: begin
      order_tag = send_cancel(ROUND_SESSION, account, instrument, sell, round_fresh_id(), ANY_PHASE,
                              order_cycle);
      reason = REASON_UNKNOWN_ORDER;
    end
    REJECT_KEEPS_DUPLICATE: begin
      order_tag = round_new(account, instrument, sell, other_id, 32'd1, order_cycle);
      reason = REASON_DUPLICATE;
    end
    REJECT_KEEPS_STATIC: begin
      order_tag = round_new(account, instrument, sell, round_fresh_id(), 32'd0, order_cycle);
      reason = REASON_BAD_QUANTITY;
    end
    default: begin
      order_tag = 0;
      reason = REASON_NONE;
    end
  endcase
  round_expect(order_tag, reason, what);

  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd450,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, REASON_CREDIT_LIMIT, {what, ", next order of 450"});
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd400,
      round_slot(
          window_start, 2, $urandom_range(3))
  );
  round_expect(tag, REASON_NONE, {what, ", next order of 400"});
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_close_all();
endtask

// Partial fill of 400 of K at 110 beside a refused new 501: 60,000 open and 44,000 executed
// leave room for exactly 46,000.
task automatic reject_keeps_partial(int arrangement, int unsigned account, int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int tag;
  string what;

  sell = 1'($urandom);
  id = round_fresh_id();
  what = $sformatf("partial fill beside a rejected order, %s", round_arrangement_name(arrangement));
  void'(round_new(account, instrument, sell, id, 32'd1000));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  void'(round_report(
      REPORT_PARTIAL_FILL, ORDER_NEW, account, instrument, id, 32'd400, report_cycle, 40'sd110
  ));
  tag = round_new(account, instrument, sell, round_fresh_id(), 32'd501, order_cycle);
  round_expect(tag, REASON_CREDIT_LIMIT, what);
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd461,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, REASON_CREDIT_LIMIT, {what, ", next order of 461"});
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd460,
      round_slot(
          window_start, 2, $urandom_range(3))
  );
  round_expect(tag, REASON_NONE, {what, ", next order of 460"});

  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_read_order(ROUND_SESSION, id, what);
  round_close_all();
endtask

// An accepted new 500 beside a report that changes nothing (unknown or malformed). The order's
// 50,000 must stay, so the account is at its limit and a new 1 in the next window is refused.
task automatic reject_keeps_order(bit malformed, int arrangement, int unsigned account,
                                  int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  report_beat_t beat;
  int tag;
  string what;

  sell = 1'($urandom);
  id = round_fresh_id();
  what = $sformatf(
      "%s report beside an accepted order, %s",
      malformed ? "malformed" : "unknown",
      round_arrangement_name(
          arrangement
      )
  );
  void'(round_new(account, instrument, sell, id, 32'd1000));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  beat = make_report(
      REPORT_PARTIAL_FILL,
      ORDER_NEW,
      8'(ROUND_SESSION),
      16'(account),
      16'(instrument),
      malformed ? id : round_fresh_id(),
      ROUND_PRICE,
      32'd100
  );
  if (malformed) beat.request = 8'd3;
  void'(send_report(beat, 1'b1, 0, ANY_PHASE, report_cycle));
  tag = round_new(account, instrument, sell, round_fresh_id(), 32'd500, order_cycle);
  round_expect(tag, REASON_NONE, what);
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd1,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, REASON_CREDIT_LIMIT, {what, ", next order of 1"});

  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_close_all();
endtask

task automatic test_round_reject_keeps_report();
  int unsigned instrument;
  int unsigned account;

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  for (int unsigned index = 8; index < 64; index++)
    round_account(index,
                  index >= 8 + ROUND_ARRANGEMENTS && index < 8 + 2 * ROUND_ARRANGEMENTS ?
                      48'd1500 : ROUND_NO_POSITION_LIMIT,
                  REJECT_KEEPS_CREDIT);
  round_configure_end();

  // FULL FILL AND A REJECTED ORDER
  account = 8;
  for (int kind = 0; kind < REJECT_KEEPS_KINDS; kind++)
    for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
      reject_keeps_fill(kind, arrangement, account++, instrument);

  // PARTIAL FILL AND A REJECTED ORDER
  for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
    reject_keeps_partial(arrangement, account++, instrument);

  // ACCEPTED ORDER AND A REPORT THAT CHANGES NOTHING
  for (int malformed = 0; malformed < 2; malformed++)
    for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
      reject_keeps_order(1'(malformed), arrangement, account++, instrument);

  round_finish();
endtask
