// Fills of an order K with a replace pending. The entry keeps reserving the larger of its live
// and requested terms, so a fill releases only the change in that reservation and the entry
// stays until the exchange answers the replace.
function automatic string fill_pending_what(string stage, int arrangement);
  return $sformatf("%s, %s", stage, round_arrangement_name(arrangement));
endfunction

// K 1,000 at 100 is replaced up to 1,200 and then filled by its live 1,000. The reservation stays
// at 1,200 and 120,000, so the account uses 220,000 and the worst case is 2,200. An ack of the
// replace with 200 live brings them down to 120,000 and 1,200.
task automatic fill_pending_up(int arrangement, int unsigned account, int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  logic [7:0] reason;
  int tag;

  sell = 1'($urandom);
  id   = round_fresh_id();
  void'(round_new(account, instrument, sell, id, 32'd1000));
  void'(round_replace(account, instrument, sell, id, 32'd1200));
  round_quiet();

  // FULL FILL OF THE LIVE TERMS
  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  void'(round_report(
      REPORT_FULL_FILL, ORDER_REPLACE, account, instrument, id, 32'd1000, report_cycle
  ));
  tag = round_new(account, instrument, sell, round_fresh_id(), 32'd1, order_cycle);
  round_expect(tag, REASON_NONE, fill_pending_what("new 1 beside the fill", arrangement));
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd1,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, round_reason(ROUND_POSITION_REASON, sell), fill_pending_what(
               "new 1 after the fill", arrangement));
  tag = round_new(account, instrument, sell, id, 32'd1,
                  round_slot(window_start, 2, $urandom_range(3)));
  round_expect(tag, REASON_DUPLICATE, fill_pending_what("new with the id of K", arrangement));
  tag = round_replace(account, instrument, sell, id, 32'd1300,
                      round_slot(window_start, 3, $urandom_range(3)));
  round_expect(tag, REASON_REPLACE_PENDING, fill_pending_what("second replace", arrangement));
  round_settle();
  round_read_order(ROUND_SESSION, id, fill_pending_what("after the fill", arrangement));
  round_read_account(account, fill_pending_what("after the fill", arrangement));

  // ACK OF THE REPLACE WITH 200 LIVE
  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  void'(round_report(REPORT_ACK, ORDER_REPLACE, account, instrument, id, 32'd200, report_cycle));
  tag = round_new(account, instrument, sell, round_fresh_id(), 32'd1000, order_cycle);
  reason = round_report_applies_first(arrangement) ? REASON_NONE : ROUND_POSITION_REASON;
  round_expect(tag, round_reason(reason, sell), fill_pending_what(
               "new 1,000 beside the ack", arrangement));
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd1,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, round_reason(reason == REASON_NONE ? ROUND_POSITION_REASON : REASON_NONE, sell),
               fill_pending_what("new 1 after the ack", arrangement));
  round_quiet();
  void'(round_report(REPORT_FULL_FILL, ORDER_NEW, account, instrument, id, 32'd200));

  round_settle();
  round_read_order(ROUND_SESSION, id, fill_pending_what("closed", arrangement));
  round_read_position(account, instrument, fill_pending_what("closed", arrangement));
  round_read_account(account, fill_pending_what("closed", arrangement));
  round_close_all();
endtask

// K 1,000 at 100 is replaced down to 400 and filled by 700 at 50. The reservation goes from 1,000
// and 100,000 to 400 and 40,000, and 35,000 is executed, so 25,000 of the 100,000 limit is free.
task automatic fill_pending_down(int arrangement, int unsigned account, int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  logic [7:0] reason;
  int tag;

  sell = 1'($urandom);
  id   = round_fresh_id();
  void'(round_new(account, instrument, sell, id, 32'd1000));
  void'(round_replace(account, instrument, sell, id, 32'd400));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  void'(round_report(
      REPORT_PARTIAL_FILL, ORDER_REPLACE, account, instrument, id, 32'd700, report_cycle, 40'sd50
  ));
  tag = round_new(account, instrument, sell, round_fresh_id(), 32'd250, order_cycle);
  reason = round_report_applies_first(arrangement) ? REASON_NONE : REASON_CREDIT_LIMIT;
  round_expect(tag, reason, fill_pending_what(
               "new 250 beside a fill under a replace down", arrangement));
  tag = round_new(
      account,
      instrument,
      sell,
      round_fresh_id(),
      32'd1,
      round_slot(
          window_start, 1, $urandom_range(3))
  );
  round_expect(tag, reason == REASON_NONE ? REASON_CREDIT_LIMIT : REASON_NONE, fill_pending_what(
               "new 1 after it", arrangement));

  round_settle();
  round_read_order(ROUND_SESSION, id, fill_pending_what("replace down", arrangement));
  round_read_position(account, instrument, fill_pending_what("replace down", arrangement));
  round_read_account(account, fill_pending_what("replace down", arrangement));
  round_close_all();
endtask

// K 1,000 at 100 is replaced up to 1,200 and filled by 1,000, then the exchange rejects the
// replace with 0 live. That closes K and frees its 1,200, leaving a worst case of 1,000 against a
// position limit of 2,000.
task automatic fill_pending_reject(int arrangement, int unsigned account, int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  logic [7:0] reason;
  int tag;

  sell = 1'($urandom);
  id   = round_fresh_id();
  void'(round_new(account, instrument, sell, id, 32'd1000));
  void'(round_replace(account, instrument, sell, id, 32'd1200));
  round_quiet();
  void'(round_report(REPORT_FULL_FILL, ORDER_REPLACE, account, instrument, id, 32'd1000));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  void'(round_report(REPORT_REJECT, ORDER_REPLACE, account, instrument, id, 32'd0, report_cycle));
  tag = round_new(account, instrument, sell, round_fresh_id(), 32'd1000, order_cycle);
  reason = round_report_applies_first(arrangement) ? REASON_NONE : ROUND_POSITION_REASON;
  round_expect(tag, round_reason(reason, sell), fill_pending_what(
               "new 1,000 beside the reject", arrangement));
  tag = round_new(account, instrument, sell, id, 32'd1,
                  round_slot(window_start, 1, $urandom_range(3)));
  round_expect(tag, round_reason(reason == REASON_NONE ? ROUND_POSITION_REASON : REASON_NONE, sell),
               fill_pending_what("new 1 with the id of K", arrangement));

  round_settle();
  round_read_position(account, instrument, fill_pending_what("reject", arrangement));
  round_read_account(account, fill_pending_what("reject", arrangement));
  round_close_all();
endtask

task automatic test_round_fill_pending_replace();
  int unsigned instrument;
  int unsigned account;

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  for (int unsigned index = 0; index < 3; index++) round_account(8 + index, 48'd2201, 96'd220_100);
  for (int unsigned index = 0; index < ROUND_ARRANGEMENTS; index++) begin
    round_account(11 + index, ROUND_NO_POSITION_LIMIT, 96'd100_000);
    round_account(16 + index, 48'd2000, ROUND_NO_CREDIT_LIMIT);
  end
  round_configure_end();

  // REPLACE UP, FILL OF THE LIVE TERMS
  account = 8;
  for (int arrangement = 0; arrangement <= ROUND_TIE; arrangement++)
    fill_pending_up(arrangement, account++, instrument);

  // REPLACE DOWN, PARTIAL FILL
  for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
    fill_pending_down(arrangement, account++, instrument);

  // REPLACE UP, FULL FILL, REJECT OF THE REPLACE
  for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
    fill_pending_reject(arrangement, account++, instrument);

  round_finish();
endtask
