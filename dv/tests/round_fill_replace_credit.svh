// A fill and then a replace of the same order K, 1,000 at 100 (100,000), in one round or in
// adjacent windows. After the fill the replace's change is measured from the filled terms, so a
// fill of 600 leaves 40,000 open and a replace to q adds max(0, 100 q - 40,000).
typedef struct {
  logic [31:0] fill;
  logic signed [PRICE_WIDTH-1:0] fill_price;
  logic [31:0] replace_quantity;
  logic [NOTIONAL_WIDTH-1:0] credit_limit;
  logic [POSITION_WIDTH-1:0] position_limit;
  int arrangement;
  logic [7:0] reason;
} fill_replace_credit_t;

localparam int FILL_REPLACE_CREDIT_CASES = 17;

function automatic fill_replace_credit_t fill_replace_credit_case(int index);
  fill_replace_credit_t c;
  c.fill = 32'd600;
  c.fill_price = ROUND_PRICE;
  c.replace_quantity = 32'd1100;
  c.credit_limit = 96'd150_000;
  c.position_limit = ROUND_NO_POSITION_LIMIT;
  c.arrangement = ROUND_REPORT_FIRST;
  c.reason = REASON_CREDIT_LIMIT;
  case (index)
    // 100,000 used, the replace adds 70,000 after the fill and 10,000 before it
    0: ;
    1: c.arrangement = ROUND_TIE;
    2: begin
      c.arrangement = ROUND_ORDER_FIRST;
      c.reason = REASON_NONE;
    end
    3: c.arrangement = ROUND_REPORT_WINDOW_BEFORE;
    4: begin
      c.arrangement = ROUND_ORDER_WINDOW_BEFORE;
      c.reason = REASON_NONE;
    end
    // exactly at the limit and one lot past it
    5: begin
      c.replace_quantity = 32'd900;
      c.reason = REASON_NONE;
    end
    6: c.replace_quantity = 32'd901;
    // fill at 90: 94,000 used, 960 reaches 150,000
    7: begin
      c.fill_price = 40'sd90;
      c.replace_quantity = 32'd960;
      c.reason = REASON_NONE;
    end
    8: begin
      c.fill_price = 40'sd90;
      c.replace_quantity = 32'd961;
      c.arrangement = ROUND_TIE;
    end
    // a replace to 500 adds 10,000 after the fill and nothing before it
    9: c.credit_limit = 96'd109_999;
    10: begin
      c.credit_limit = 96'd110_000;
      c.arrangement = ROUND_TIE;
      c.reason = REASON_NONE;
    end
    // fill at 110 puts the account 6,000 over a limit of 100,000. A replace that adds nothing
    // is not checked, one that adds 100 is refused.
    11: begin
      c.fill_price = 40'sd110;
      c.replace_quantity = 32'd300;
      c.credit_limit = 96'd100_000;
      c.reason = REASON_NONE;
    end
    12: begin
      c.fill_price = 40'sd110;
      c.replace_quantity = 32'd401;
      c.credit_limit = 96'd100_000;
    end
    // quantity: a worst case of 600 + 400 + 700 after the fill, 1,000 + 100 before it
    13: begin
      c.credit_limit = ROUND_NO_CREDIT_LIMIT;
      c.position_limit = 48'd1650;
      c.reason = ROUND_POSITION_REASON;
    end
    14: begin
      c.credit_limit = ROUND_NO_CREDIT_LIMIT;
      c.position_limit = 48'd1700;
      c.arrangement = ROUND_TIE;
      c.reason = REASON_NONE;
    end
    15: begin
      c.credit_limit = ROUND_NO_CREDIT_LIMIT;
      c.position_limit = 48'd1650;
      c.arrangement = ROUND_ORDER_FIRST;
      c.reason = REASON_NONE;
    end
    default: begin
      c.credit_limit = ROUND_NO_CREDIT_LIMIT;
      c.position_limit = 48'd1650;
      c.arrangement = ROUND_REPORT_WINDOW_BEFORE;
      c.reason = ROUND_POSITION_REASON;
    end
  endcase
  if (index >= 9 && index <= 10) c.replace_quantity = 32'd500;
  return c;
endfunction

task automatic fill_replace_credit_run(int index, int unsigned account, int unsigned instrument);
  fill_replace_credit_t c;
  logic [63:0] id;
  bit sell;
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int order_tag;
  int report_tag;
  string what;

  c = fill_replace_credit_case(index);
  sell = 1'($urandom);
  id = round_fresh_id();
  what = $sformatf(
      "case %0d, fill %0d at %0d, replace to %0d, %s, %s",
      index,
      c.fill,
      c.fill_price,
      c.replace_quantity,
      round_arrangement_name(
          c.arrangement
      ),
      sell ? "sell" : "buy"
  );
  void'(round_new(account, instrument, sell, id, 32'd1000));
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(c.arrangement, window_start, report_cycle, order_cycle);
  report_tag = round_report(REPORT_PARTIAL_FILL, ORDER_NEW, account, instrument, id, c.fill,
                            report_cycle, c.fill_price);
  order_tag = round_replace(account, instrument, sell, id, c.replace_quantity, order_cycle);
  round_expect(order_tag, round_reason(c.reason, sell), what);
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);

  round_settle();
  round_read_position(account, instrument, what);
  round_read_account(account, what);
  round_read_order(ROUND_SESSION, id, what);
  round_close_all();
endtask

task automatic test_round_fill_replace_credit();
  int unsigned instrument;

  instrument = 40;
  start_gate();
  start_of_day(8, 8, 4);
  round_configure_begin();
  round_instrument(instrument);
  for (int index = 0; index < FILL_REPLACE_CREDIT_CASES; index++) begin
    fill_replace_credit_t c;
    c = fill_replace_credit_case(index);
    round_account(8 + index, c.position_limit, c.credit_limit);
  end
  round_configure_end();

  for (int index = 0; index < FILL_REPLACE_CREDIT_CASES; index++)
    fill_replace_credit_run(index, 8 + index, instrument);

  round_finish();
endtask
