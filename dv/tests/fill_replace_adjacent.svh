// A fill and a replace of one order, from seven cycles apart in one order of arrival to seven in
// the other. K is 10 at 100, so its open notional is 1,000.
localparam int FILL_REPLACE_CREDIT = 0;  // fill 6, replace to 11, credit limit 1,500
localparam int FILL_REPLACE_POSITION = 1;  // fill 6, replace to 11, position limit 15
localparam int FILL_REPLACE_FULL = 2;  // fill 10, replace to 10
localparam int FILL_REPLACE_KINDS = 3;
localparam int FILL_REPLACE_SPREAD = 7;

task automatic fill_replace_case(int kind, int offset, int unsigned account,
                                 int unsigned instrument);
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  logic [31:0] fill;
  logic [31:0] replace_quantity;
  logic [7:0] reason;
  int order_tag;
  int report_tag;
  string what;

  sell = 1'($urandom);
  id = round_fresh_id();
  what = $sformatf("kind %0d, replace %0d cycles after the fill, %s", kind, offset,
                   sell ? "sell" : "buy");
  void'(round_new(account, instrument, sell, id, 32'd10));
  round_quiet();

  // Fill first: open 400 and executed 600 leave 1,000 used, and the replace adds 700 (credit
  // 1,700, or a worst case of 6 + 4 + 7 = 17). Replace first: it adds 100 and 1 only.
  fill = kind == FILL_REPLACE_FULL ? 32'd10 : 32'd6;
  replace_quantity = kind == FILL_REPLACE_FULL ? 32'd10 : 32'd11;
  if (offset < 0) reason = REASON_NONE;
  else if (kind == FILL_REPLACE_CREDIT) reason = REASON_CREDIT_LIMIT;
  else if (kind == FILL_REPLACE_POSITION) reason = round_reason(ROUND_POSITION_REASON, sell);
  else reason = REASON_UNKNOWN_ORDER;

  @(posedge clk);
  window_start = round_window_at(16);
  report_cycle = window_start + longint'($urandom_range(3));
  order_cycle = longint'(longint'(report_cycle) + longint'(offset));
  report_tag = round_report(
      kind == FILL_REPLACE_FULL ? REPORT_FULL_FILL : REPORT_PARTIAL_FILL,
      ORDER_NEW,
      account,
      instrument,
      id,
      fill,
      report_cycle
  );
  order_tag = round_replace(account, instrument, sell, id, replace_quantity, order_cycle);
  round_expect(order_tag, reason, what);
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_read_order(ROUND_SESSION, id, what);
  round_close_all();
endtask

task automatic test_fill_replace_adjacent();
  int unsigned instrument;
  int unsigned cases;

  instrument = 40;
  cases = 2 * FILL_REPLACE_SPREAD + 1;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  for (int unsigned index = 0; index < cases; index++) begin
    round_account(8 + index, ROUND_NO_POSITION_LIMIT, 96'd1500);
    round_account(8 + cases + index, 48'd15, ROUND_NO_CREDIT_LIMIT);
    round_account(8 + 2 * cases + index, ROUND_NO_POSITION_LIMIT, ROUND_NO_CREDIT_LIMIT);
  end
  round_configure_end();

  for (int kind = 0; kind < FILL_REPLACE_KINDS; kind++)
    for (int offset = -FILL_REPLACE_SPREAD; offset <= FILL_REPLACE_SPREAD; offset++)
      fill_replace_case(kind, offset, 8 + kind * cases + (offset + FILL_REPLACE_SPREAD),
                        instrument);

  round_finish();
endtask
