string LIFECYCLE_TESTS[$] = '{
    "lifecycle_limits", "lifecycle_notional", "lifecycle_reports", "lifecycle_keys"
};

localparam logic signed [PRICE_WIDTH-1:0] LIFE_PRICE_TOP = 40'sh7f_ffff_ffff;
localparam logic signed [PRICE_WIDTH-1:0] LIFE_PRICE_BOTTOM = 40'sh80_0000_0000;
localparam logic [23:0] LIFE_MULTIPLIER_TOP = 24'hff_ffff;
localparam logic [31:0] LIFE_COLLAR_TOP = 32'h7fff_ffff;
localparam logic [47:0] LIFE_NET_TOP = 48'h7fff_ffff_ffff;
localparam logic [47:0] LIFE_NET_BOTTOM = 48'h8000_0000_0000;
localparam logic [47:0] LIFE_HALF_RANGE = 48'h8000_0000_0000;  // 2^47, as an unsigned quantity
localparam logic [95:0] LIFE_CREDIT_TOP = {96{1'b1}};
localparam logic [95:0] LIFE_CREDIT_HALF = 96'h8000_0000_0000_0000_0000_0000;
localparam logic [63:0] LIFE_ID_TOP = 64'hffff_ffff_ffff_ffff;
localparam int unsigned LIFE_WIDE_INSTRUMENT = 300;  // at or above the instrument count
// Accounts of the sign-flip cases, whose positions on instruments 1 and 2 keep out of the sets
// that the other limit cases fill or write
localparam int unsigned LIFE_FLIP_ACCOUNTS[5] = '{9, 12, 13, 14, 15};

logic [63:0] life_next_id = 64'h4c00_0000;

function automatic bit lifecycle_test_known(string name);
  foreach (LIFECYCLE_TESTS[index]) if (LIFECYCLE_TESTS[index] == name) return 1'b1;
  return 1'b0;
endfunction

function automatic bit lifecycle_test_selected();
  string requested;
  if (!$value$plusargs("TEST=%s", requested)) return 1'b0;
  return lifecycle_test_known(requested);
endfunction

task automatic run_lifecycle_test();
  string requested;
  void'($value$plusargs("TEST=%s", requested));
  case (requested)
    "lifecycle_limits": test_lifecycle_limits();
    "lifecycle_notional": test_lifecycle_notional();
    "lifecycle_reports": test_lifecycle_reports();
    "lifecycle_keys": test_lifecycle_keys();
    default: ;
  endcase
endtask

// ORDER HELPERS
// Each order carries the reason that the case reads from the rules, checked against the model and
// the gate.
function automatic logic [63:0] life_id();
  return life_next_id++;
endfunction

task automatic life_new(int unsigned session, int unsigned account, int unsigned instrument,
                        bit sell, logic [63:0] id, logic signed [PRICE_WIDTH-1:0] price,
                        logic [31:0] quantity, logic [7:0] reason, string what);
  round_expect(send_new(session, account, instrument, sell, id, price, quantity), reason, what);
endtask

task automatic life_replace(int unsigned session, int unsigned account, int unsigned instrument,
                            bit sell, logic [63:0] id, logic signed [PRICE_WIDTH-1:0] price,
                            logic [31:0] quantity, logic [7:0] reason, string what);
  round_expect(send_replace(session, account, instrument, sell, id, price, quantity), reason, what);
endtask

task automatic life_cancel(int unsigned session, int unsigned account, int unsigned instrument,
                           bit sell, logic [63:0] id, logic [7:0] reason, string what);
  round_expect(send_cancel(session, account, instrument, sell, id), reason, what);
endtask

task automatic life_write_position(int unsigned account, int unsigned instrument, int unsigned way,
                                   logic [47:0] net, logic [47:0] open_buy,
                                   logic [47:0] open_sell);
  position_entry_t position;
  logic [1:0] resp;
  position = '0;
  position.valid = 1'b1;
  position.account = 16'(account);
  position.instrument = 16'(instrument);
  position.net = net;
  position.open_buy = open_buy;
  position.open_sell = open_sell;
  table_write(TABLE_POSITION, erd_model_pkg::position_set_of(16'(account), 16'(instrument)),
              image_t'(position), resp, way);
  if (resp !== RESP_OKAY)
    tb_error($sformatf("position %0d/%0d write refused", account, instrument));
endtask

// Closes an entry the model holds open, so that open-order sets do not fill across cases.
task automatic life_close(int unsigned session, logic [63:0] id);
  order_entry_t entry;
  if (model.get_order(8'(session), id, entry))
    void'(send_answer(
        REPORT_UNSOLICITED, ORDER_NEW, session, 32'(entry.account), 32'(entry.instrument), id
    ));
endtask

// A fill that flips the sign of a position, and an order on the same side as the position had
// before the flip, in one round or in adjacent windows. The fill lowers the figure that the order
// is checked on, so the order passes exactly when the fill applies first, and an order of one
// more unit in a later window then fails.
task automatic life_flip_case(int arrangement, bit sell, int unsigned account,
                              int unsigned instrument);
  logic [63:0] first, rest, opposite, order_id, follow_id;
  longint unsigned window_start, report_cycle, order_cycle;
  int order_tag, report_tag;
  logic [7:0] limit_reason;
  bit report_first;
  string what;

  what = $sformatf("sign flip under a %s, %s", sell ? "sale" : "buy",
                   round_arrangement_name(arrangement));
  limit_reason = round_reason(ROUND_POSITION_REASON, sell);
  report_first = round_report_applies_first(arrangement);
  first = life_id();
  rest = life_id();
  opposite = life_id();
  order_id = life_id();
  follow_id = life_id();
  life_new(0, account, instrument, sell, first, ROUND_PRICE, 32'd3, REASON_NONE,
           {what, ", first 3"});
  round_quiet();
  void'(send_fill(0, account, instrument, first, ROUND_PRICE, 32'd3, 1'b1));
  round_quiet();
  life_new(0, account, instrument, sell, rest, ROUND_PRICE, 32'd7, REASON_NONE,
           {what, ", 7 more to the limit"});
  life_new(0, account, instrument, !sell, opposite, ROUND_PRICE, 32'd10, REASON_NONE,
           {what, ", 10 the other way"});
  round_quiet();

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(arrangement, window_start, report_cycle, order_cycle);
  report_tag = send_fill(0, account, instrument, opposite, ROUND_PRICE, 32'd10, 1'b1, ORDER_NEW,
                         ANY_PHASE, report_cycle);
  order_tag = send_new(0, account, instrument, sell, order_id, ROUND_PRICE, 32'd10, ANY_PHASE,
                       order_cycle);
  round_expect(order_tag, report_first ? REASON_NONE : limit_reason, {what, ", order of 10"});
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);
  life_new(0, account, instrument, sell, follow_id, ROUND_PRICE, 32'd1,
           report_first ? limit_reason : REASON_NONE, {what, ", order of 1 after it"});
  round_settle();
  life_close(0, rest);
  life_close(0, order_id);
  life_close(0, follow_id);
  round_quiet();
endtask

// LIMITS
// Account 1 trades instrument 1 with long and short limits of 10, account 2 with a credit limit
// of 10,000, account 3 with limits of 5 on six instruments whose positions share one set. Accounts 4
// and 5 hold positions written at the ends of the 48-bit range.
task automatic test_lifecycle_limits();
  account_row_t row;
  logic [63:0] buy_first, sell_first, buy_second, sell_second, credit_first, sale;
  logic [63:0] shared[6];
  int unsigned instruments[$];
  int unsigned set;
  int unsigned ways[int];

  start_gate();
  start_of_day(1, 1, 1);
  round_configure_begin();
  round_instrument(1);
  round_instrument(2);
  round_instrument(3);
  round_account(1, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_account(2, ROUND_NO_POSITION_LIMIT, 96'd10_000);
  round_account(3, 48'd5, ROUND_NO_CREDIT_LIMIT);
  foreach (LIFE_FLIP_ACCOUNTS[index])
    round_account(LIFE_FLIP_ACCOUNTS[index], 48'd10, ROUND_NO_CREDIT_LIMIT);
  row = make_account(3'd4);
  row.long_limit = LIFE_HALF_RANGE + 48'd10;
  row.short_limit = LIFE_HALF_RANGE + 48'd5;
  load_account(4, row);
  row = make_account(3'd5);
  row.long_limit = 48'hffff_ffff_ffff;
  row.short_limit = 48'hffff_ffff_ffff;
  load_account(5, row);
  set = erd_model_pkg::position_set_of(16'd3, 16'd9);
  for (int unsigned instrument = 9; instrument < INSTRUMENTS && instruments.size() < 6;
       instrument++) begin
    if (erd_model_pkg::position_set_of(16'd3, 16'(instrument)) != set) continue;
    instruments.push_back(instrument);
    round_instrument(instrument);
  end
  if (instruments.size() < 6) tb_error("could not find six position keys of one set");
  round_configure_end();

  // SIGN FLIPS AGAINST THE POSITION LIMITS
  buy_first = life_id();
  life_new(0, 1, 1, 1'b0, buy_first, ROUND_PRICE, 32'd8, REASON_NONE, "buy of 8 on flat");
  round_quiet();
  void'(send_fill(0, 1, 1, buy_first, ROUND_PRICE, 32'd8, 1'b1));
  round_quiet();
  sell_first = life_id();
  life_new(0, 1, 1, 1'b1, sell_first, ROUND_PRICE, 32'd18, REASON_NONE,
           "sale of 18 on net 8, at the short limit");
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT,
           "sale one past the short limit on net 8");
  round_quiet();
  void'(send_fill(0, 1, 1, sell_first, ROUND_PRICE, 32'd18, 1'b1));
  round_quiet();
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT, "sale on net -10");
  buy_second = life_id();
  life_new(0, 1, 1, 1'b0, buy_second, ROUND_PRICE, 32'd20, REASON_NONE,
           "buy of 20 on net -10, at the long limit");
  life_new(0, 1, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit on net -10");
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT,
           "sale beside 20 open to buy on net -10");
  round_quiet();
  void'(send_fill(0, 1, 1, buy_second, ROUND_PRICE, 32'd15));
  round_quiet();

  // Net 5 with 5 open to buy. A replace is checked on the side of the entry it names, so one whose
  // side field says sell still meets the long limit.
  life_replace(0, 1, 1, 1'b1, buy_second, ROUND_PRICE, 32'd6, REASON_LONG_LIMIT,
               "replace up by 1 after a fill of 15, side field sell");
  life_replace(0, 1, 1, 1'b0, buy_second, ROUND_PRICE, 32'd6, REASON_LONG_LIMIT,
               "replace up by 1 after a fill of 15");
  life_replace(0, 1, 1, 1'b0, buy_second, ROUND_PRICE + 1, 32'd5, REASON_NONE,
               "replace at the filled leaves and a higher price, at the long limit");
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 0, 1, 1, buy_second, ROUND_PRICE + 1, 32'd5));
  round_quiet();
  life_replace(0, 1, 1, 1'b0, buy_second, ROUND_PRICE, 32'd2, REASON_NONE,
               "replace down at the long limit");
  round_quiet();
  void'(send_answer(REPORT_REJECT, ORDER_REPLACE, 0, 1, 1, buy_second, ROUND_PRICE + 1, 32'd5));
  sell_second = life_id();
  life_new(0, 1, 1, 1'b1, sell_second, ROUND_PRICE, 32'd15, REASON_NONE,
           "sale of 15 on net 5, at the short limit");
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT,
           "sale one past the short limit on net 5");
  round_quiet();
  void'(send_fill(0, 1, 1, sell_second, ROUND_PRICE, 32'd12));
  round_quiet();

  // Net -7, 5 open to buy and 3 open to sell
  life_new(0, 1, 1, 1'b0, life_id(), ROUND_PRICE, 32'd12, REASON_NONE,
           "buy of 12 on net -7, at the long limit");
  life_new(0, 1, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit on net -7");
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT,
           "sale one past the short limit on net -7");
  // A cancel names its order by key, so a side field of the other side still matches.
  life_cancel(0, 1, 1, 1'b0, sell_second, REASON_NONE, "cancel of a sale with side field buy");
  life_replace(0, 1, 1, 1'b1, sell_second, ROUND_PRICE, 32'd1, REASON_CANCEL_PENDING,
               "replace behind a cancel");
  round_quiet();
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, 1, 1, sell_second));
  round_quiet();
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd4, REASON_SHORT_LIMIT,
           "sale of 4 on net -7 after the cancel ack");
  life_new(0, 1, 1, 1'b1, life_id(), ROUND_PRICE, 32'd3, REASON_NONE,
           "sale of 3 on net -7 after the cancel ack, at the short limit");
  round_quiet();

  // CREDIT AGAINST REPLACES AND PARTIAL FILLS
  credit_first = life_id();
  life_new(0, 2, 1, 1'b0, credit_first, ROUND_PRICE, 32'd60, REASON_NONE, "buy of 6,000");
  round_quiet();
  void'(send_fill(0, 2, 1, credit_first, ROUND_PRICE, 32'd20));
  round_quiet();
  // 4,000 open and 2,000 executed
  life_new(0, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd40, REASON_NONE,
           "buy of 4,000, at the credit limit");
  life_new(0, 2, 1, 1'b0, life_id(), 40'sd1, 32'd1, REASON_CREDIT_LIMIT,
           "buy of 1 past the credit limit");
  life_replace(0, 2, 1, 1'b0, credit_first, ROUND_PRICE + 1, 32'd40, REASON_CREDIT_LIMIT,
               "replace of the filled leaves one increment up");
  life_replace(0, 2, 1, 1'b0, credit_first, ROUND_PRICE + 2, 32'd39, REASON_NONE,
               "replace to a higher price and a lower notional (3,978)");
  round_quiet();
  void'(send_fill(0, 2, 1, credit_first, ROUND_PRICE, 32'd10));
  round_quiet();
  // 3,978 requested, 4,000 open elsewhere, 3,000 executed
  life_new(0, 2, 1, 1'b0, life_id(), 40'sd1, 32'd1, REASON_CREDIT_LIMIT,
           "buy while fills hold the account over its limit");
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 0, 2, 1, credit_first, ROUND_PRICE + 2, 32'd29));
  round_quiet();
  life_new(0, 2, 1, 1'b0, life_id(), 40'sd42, 32'd1, REASON_NONE,
           "buy of 42 after the replace ack, at the credit limit");
  life_new(0, 2, 1, 1'b0, life_id(), 40'sd1, 32'd1, REASON_CREDIT_LIMIT,
           "buy of 1 after the replace ack, past the credit limit");
  round_quiet();

  // A SHARED POSITION SET
  foreach (shared[index]) shared[index] = life_id();
  for (int index = 0; index < 3; index++)
    life_new(0, 3, instruments[index], 1'b0, shared[index], ROUND_PRICE, 32'd1, REASON_NONE,
             $sformatf("way %0d of the shared set", index));
  life_new(0, 3, instruments[3], 1'b0, life_id(), ROUND_PRICE, 32'd6, REASON_LONG_LIMIT,
           "new key of the shared set over the long limit");
  life_new(0, 3, instruments[3], 1'b0, life_id(), ROUND_PRICE, 32'd0, REASON_BAD_QUANTITY,
           "new key of the shared set with no quantity");
  life_new(0, 3, instruments[4], 1'b0, shared[4], ROUND_PRICE, 32'd1, REASON_NONE,
           "last way of the shared set, after two rejected new keys");
  life_new(0, 3, instruments[5], 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_POSITION_SET_FULL,
           "new key of the full set");
  life_new(0, 3, instruments[3], 1'b0, life_id(), ROUND_PRICE, 32'd6, REASON_POSITION_SET_FULL,
           "new key of the full set over the long limit");
  life_new(0, 3, instruments[3], 1'b0, life_id(), ROUND_PRICE, 32'd0, REASON_BAD_QUANTITY,
           "new key of the full set with no quantity");
  life_new(0, 3, instruments[5], 1'b0, shared[4], ROUND_PRICE, 32'd1, REASON_DUPLICATE,
           "duplicate id on a new key of the full set");
  round_quiet();
  void'(send_fill(0, 3, instruments[0], shared[0], ROUND_PRICE, 32'd1, 1'b1));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, 3, instruments[1], shared[1]));
  round_quiet();
  life_new(0, 3, instruments[5], 1'b0, shared[5], ROUND_PRICE, 32'd1, REASON_NONE,
           "new key on the way freed by a cancel ack");
  life_new(0, 3, instruments[3], 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_POSITION_SET_FULL,
           "new key of the set full again, a filled position kept");
  sale = life_id();
  life_new(0, 3, instruments[0], 1'b1, sale, ROUND_PRICE, 32'd1, REASON_NONE,
           "sale of the filled position");
  round_quiet();
  void'(send_fill(0, 3, instruments[0], sale, ROUND_PRICE, 32'd1, 1'b1));
  round_quiet();
  life_new(0, 3, instruments[3], 1'b0, shared[3], ROUND_PRICE, 32'd1, REASON_NONE,
           "new key on the way freed by a fill to flat");
  round_settle();
  round_read_position(3, instruments[0], "position filled to flat");

  // SIGN FLIPS IN ONE ROUND
  for (int arrangement = 0; arrangement < ROUND_ARRANGEMENTS; arrangement++)
    for (int side = 0; side < 2; side++)
      life_flip_case(arrangement, 1'(side), LIFE_FLIP_ACCOUNTS[arrangement], 1 + side);

  // THE ENDS OF THE 48-BIT RANGE
  // Positions are written through the table window, so the sums need 49 bits. The limits of
  // accounts 4 and 5 lie above the net range and are read as 2^47 - 1 long and 2^47 short.
  set_enable(1'b0);
  wait_cycles(4 * PHASES);
  ways.delete();
  begin
    int unsigned keys_account[4] = '{4, 4, 5, 5};
    int unsigned keys_instrument[4] = '{2, 3, 2, 3};
    logic [47:0] keys_net[4] = '{LIFE_NET_TOP, LIFE_NET_BOTTOM, LIFE_NET_TOP, LIFE_NET_BOTTOM};
    logic [47:0] keys_buy[4] = '{48'd0, 48'd0, LIFE_HALF_RANGE, 48'd0};
    logic [47:0] keys_sell[4] = '{48'd0, 48'd0, 48'd0, LIFE_HALF_RANGE - 48'd1};
    for (int index = 0; index < 4; index++) begin
      set = erd_model_pkg::position_set_of(16'(keys_account[index]), 16'(keys_instrument[index]));
      if (!ways.exists(set)) ways[set] = 0;
      life_write_position(keys_account[index], keys_instrument[index], ways[set],
                          keys_net[index], keys_buy[index], keys_sell[index]);
      ways[set]++;
    end
  end
  set_enable(1'b1);
  wait_cycles(4 * PHASES);
  life_new(0, 4, 2, 1'b0, life_id(), ROUND_PRICE, 32'd12, REASON_LONG_LIMIT,
           "buy of 12 on net 2^47 - 1, long limit 2^47 + 10");
  life_new(0, 4, 2, 1'b0, life_id(), ROUND_PRICE, 32'd11, REASON_LONG_LIMIT,
           "buy of 11 on net 2^47 - 1, long limit 2^47 + 10 read as 2^47 - 1");
  life_new(0, 4, 2, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy of 1 on net 2^47 - 1, past the long limit read as 2^47 - 1");
  life_new(0, 4, 3, 1'b1, life_id(), ROUND_PRICE, 32'd6, REASON_SHORT_LIMIT,
           "sale of 6 on net -2^47, short limit 2^47 + 5");
  life_new(0, 4, 3, 1'b1, life_id(), ROUND_PRICE, 32'd5, REASON_SHORT_LIMIT,
           "sale of 5 on net -2^47, short limit 2^47 + 5 read as 2^47");
  life_new(0, 4, 3, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT,
           "sale of 1 on net -2^47, past the short limit read as 2^47");
  life_new(0, 5, 2, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy of 1 on a long figure of 2^48 - 1, long limit 2^48 - 1");
  life_new(0, 5, 3, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_LIMIT,
           "sale of 1 on a short figure of 2^48 - 1, short limit 2^48 - 1");
  life_new(0, 5, 3, 1'b0, life_id(), ROUND_PRICE, 32'hffff_ffff, REASON_NONE,
           "buy of 2^32 - 1 on net -2^47");
  life_new(0, 5, 2, 1'b1, life_id(), ROUND_PRICE, 32'hffff_ffff, REASON_NONE,
           "sale of 2^32 - 1 on net 2^47 - 1");
  round_finish();
endtask

// NOTIONAL AND PRICE EXTREMES
// Orders at the ends of the price range, the largest multiplier and quantity, notionals on both
// sides of 2^64 and collars whose bounds pass the ends of the price range.
task automatic test_lifecycle_notional();
  instrument_row_t row;
  account_row_t account;
  logic [63:0] top_buy, bottom_sale, bottom_pair, tick_sale, large_buy;
  logic signed [PRICE_WIDTH-1:0] tick_top;

  start_gate();
  start_of_day(1, 2, 1);
  round_configure_begin();
  // 1: largest multiplier, reference at the top of the price range
  load_instrument(1, make_instrument(LIFE_MULTIPLIER_TOP, 32'd1, 32'd1));
  load_reference(1, LIFE_PRICE_TOP, tod_ns);
  // 2: largest multiplier, reference at the bottom
  load_instrument(2, make_instrument(LIFE_MULTIPLIER_TOP, 32'd1, 32'd1));
  load_reference(2, LIFE_PRICE_BOTTOM, tod_ns);
  // 3: basis-point collars of 65,535 on a reference at the bottom
  row = make_instrument(24'd1, 32'd1, 32'd1);
  row.collar_bps = 1'b1;
  row.collar_buy = 32'd65_535;
  row.collar_sell = 32'd65_535;
  load_instrument(3, row);
  load_reference(3, LIFE_PRICE_BOTTOM, tod_ns);
  // 4: (2^32 - 1) x 6,700,417 x 641 is 2^64 - 1
  load_instrument(4, make_instrument(24'd641, 32'd1, 32'd1));
  load_reference(4, 40'sd6_700_417, tod_ns);
  // 5: 2^31 x 2^20 x 2^13 is 2^64
  load_instrument(5, make_instrument(24'd8192, 32'd1, 32'd1));
  load_reference(5, 40'sd1_048_576, tod_ns);
  // 6: a tick of 2^31, reference at the bottom
  load_instrument(6, make_instrument(24'd1, 32'h8000_0000, 32'd1));
  load_reference(6, LIFE_PRICE_BOTTOM, tod_ns);
  // 7: a tick of 2^32 - 1, whose reciprocal is 257
  tick_top = 40'sd128 * 40'sd4_294_967_295;
  load_instrument(7, make_instrument(24'd1, 32'hffff_ffff, 32'd1));
  load_reference(7, tick_top, tod_ns);
  account = make_account(3'd2);
  account.max_notional = 64'hffff_ffff_ffff_fffe;
  load_account(2, account);
  round_configure_end();

  // COLLARS AT THE ENDS OF THE PRICE RANGE
  // The increment bound of 2^31 - 1 passes the top of the range above the reference, and the
  // bottom below it.
  top_buy = life_id();
  life_new(0, 1, 1, 1'b0, top_buy, LIFE_PRICE_TOP, 32'd1, REASON_NONE,
           "buy at the top price and multiplier, reference at the top");
  life_new(0, 1, 1, 1'b1, life_id(), LIFE_PRICE_TOP - 40'(LIFE_COLLAR_TOP), 32'd1, REASON_NONE,
           "sale at the sell bound below a reference at the top");
  life_new(0, 1, 1, 1'b1, life_id(), LIFE_PRICE_TOP - 40'(LIFE_COLLAR_TOP) - 1, 32'd1,
           REASON_COLLAR, "sale one below the sell bound");
  bottom_sale = life_id();
  life_new(0, 1, 2, 1'b1, bottom_sale, LIFE_PRICE_BOTTOM, 32'd1, REASON_NONE,
           "sale at the bottom price, reference at the bottom");
  life_new(0, 1, 2, 1'b0, life_id(), LIFE_PRICE_BOTTOM + 40'(LIFE_COLLAR_TOP), 32'd1,
           REASON_NONE, "buy at the buy bound above a reference at the bottom");
  life_new(0, 1, 2, 1'b0, life_id(), LIFE_PRICE_BOTTOM + 40'(LIFE_COLLAR_TOP) + 1, 32'd1,
           REASON_COLLAR, "buy one above the buy bound");
  life_new(0, 1, 3, 1'b0, life_id(), LIFE_PRICE_TOP, 32'd1, REASON_NONE,
           "buy at the top price under a basis-point bound past the range");
  life_new(0, 1, 3, 1'b1, life_id(), LIFE_PRICE_BOTTOM, 32'd1, REASON_NONE,
           "sale at the bottom price under a basis-point bound past the range");

  // NOTIONAL ON BOTH SIDES OF 2^64
  life_new(0, 1, 1, 1'b0, life_id(), LIFE_PRICE_TOP, 32'd2, REASON_NONE,
           "buy of 2 at the top price and multiplier, below 2^64");
  life_new(0, 1, 1, 1'b0, life_id(), LIFE_PRICE_TOP, 32'd3, REASON_MAX_NOTIONAL,
           "buy of 3 at the top price and multiplier, above 2^64");
  bottom_pair = life_id();
  life_new(0, 1, 2, 1'b1, bottom_pair, LIFE_PRICE_BOTTOM, 32'd2, REASON_NONE,
           "sale of 2 at the bottom price, 2^64 - 2^40");
  life_new(0, 1, 2, 1'b1, life_id(), LIFE_PRICE_BOTTOM, 32'd3, REASON_MAX_NOTIONAL,
           "sale of 3 at the bottom price");
  life_new(0, 1, 4, 1'b0, life_id(), 40'sd6_700_417, 32'hffff_ffff, REASON_NONE,
           "notional of 2^64 - 1 at the maximum notional");
  life_new(0, 2, 4, 1'b0, life_id(), 40'sd6_700_417, 32'hffff_ffff, REASON_MAX_NOTIONAL,
           "notional of 2^64 - 1 one past the maximum notional");
  life_new(0, 1, 5, 1'b0, life_id(), 40'sd1_048_576, 32'h8000_0000, REASON_MAX_NOTIONAL,
           "notional of exactly 2^64");
  life_new(0, 1, 5, 1'b0, life_id(), 40'sd1_048_576, 32'h7fff_ffff, REASON_NONE,
           "notional of 2^64 - 2^33");

  // TICKS AT THE ENDS OF THE RANGE
  tick_sale = life_id();
  life_new(0, 1, 6, 1'b1, tick_sale, LIFE_PRICE_BOTTOM, 32'd1, REASON_NONE,
           "sale at -2^39 on a tick of 2^31");
  life_new(0, 1, 6, 1'b1, life_id(), LIFE_PRICE_BOTTOM + 40'sh80_0000_00, 32'd1, REASON_NONE,
           "sale at -2^39 + 2^31 on a tick of 2^31");
  life_new(0, 1, 6, 1'b1, life_id(), LIFE_PRICE_BOTTOM + 1, 32'd1, REASON_TICK,
           "sale at -2^39 + 1 on a tick of 2^31");
  life_new(0, 1, 6, 1'b1, life_id(), LIFE_PRICE_TOP - 40'sh7fff_ffff, 32'd1, REASON_NONE,
           "sale at 2^39 - 2^31 on a tick of 2^31");
  life_new(0, 1, 6, 1'b1, life_id(), LIFE_PRICE_TOP, 32'd1, REASON_TICK,
           "sale at 2^39 - 1 on a tick of 2^31");
  life_new(0, 1, 7, 1'b0, life_id(), tick_top, 32'd1, REASON_NONE,
           "buy at 128 ticks of 2^32 - 1");
  life_new(0, 1, 7, 1'b0, life_id(), tick_top + 1, 32'd1, REASON_TICK,
           "buy one above 128 ticks of 2^32 - 1");
  life_new(0, 1, 7, 1'b0, life_id(), tick_top - 40'sd4_294_967_295, 32'd1, REASON_NONE,
           "buy at 127 ticks of 2^32 - 1");
  life_new(0, 1, 7, 1'b0, life_id(), tick_top - 40'sd4_294_967_296, 32'd1, REASON_TICK,
           "buy one below 127 ticks of 2^32 - 1");
  life_new(0, 1, 7, 1'b1, life_id(), -tick_top, 32'd1, REASON_COLLAR,
           "sale at -128 ticks of 2^32 - 1, aligned but outside the collar");
  round_quiet();

  // FILLS AND ANSWERS AT THE ENDS OF THE RANGE
  // Executed notional of f x |p| x multiplier with |p| = 2^39, and live terms taken from an ack.
  void'(send_fill(0, 1, 2, bottom_sale, LIFE_PRICE_BOTTOM, 32'd1, 1'b1));
  void'(send_fill(0, 1, 1, top_buy, LIFE_PRICE_TOP, 32'hffff_ffff, 1'b1));
  round_quiet();
  life_replace(0, 1, 2, 1'b1, bottom_pair, LIFE_PRICE_BOTTOM, 32'd1, REASON_NONE,
               "replace down at the bottom price");
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 0, 1, 2, bottom_pair, LIFE_PRICE_BOTTOM,
                    32'd2));
  round_quiet();
  void'(send_fill(0, 1, 2, bottom_pair, LIFE_PRICE_BOTTOM, 32'hffff_ffff, 1'b1));
  round_quiet();
  // About 2^96 - 2^72 is executed now, and one more overfill saturates it.
  large_buy = life_id();
  life_new(0, 1, 4, 1'b0, large_buy, 40'sd6_700_417, 32'hffff_ffff, REASON_NONE,
           "notional of 2^64 - 1 with about 2^96 - 2^72 executed");
  round_quiet();
  void'(send_fill(0, 1, 4, large_buy, LIFE_PRICE_BOTTOM, 32'hffff_ffff, 1'b1));
  round_quiet();
  life_new(0, 1, 5, 1'b0, life_id(), 40'sd1_048_576, 32'd1, REASON_CREDIT_OVERFLOW,
           "buy on a saturated executed notional");
  life_replace(0, 1, 6, 1'b1, tick_sale, LIFE_PRICE_BOTTOM + 40'sh80_0000_00, 32'd1, REASON_NONE,
               "replace to a lower notional on a saturated executed notional");
  round_settle();
  round_read_account(1, "account of the extreme fills");
  round_read_order(0, bottom_pair, "entry closed by an overfill");
  round_finish();
endtask

// REPORTS AND KEYS
// Orders from all 32 sessions with one shared client order id, reports whose fields alias an entry
// only in their low bits, answers to a request other than the one the entry waits for, and late
// reports of closed orders.
task automatic test_lifecycle_reports();
  logic [63:0] shared_id = 64'hfeed_0000_0000_0001;
  logic [63:0] first, second, third, cancelled;
  int unsigned aliased[3] = '{1, 16, 31};

  start_gate();
  start_of_day(1, 8, SESSIONS);
  round_configure_begin();
  round_instrument(1);
  round_instrument(2);
  round_account(2, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_configure_end();

  // ALL SESSIONS, ONE CLIENT ORDER ID
  for (int session = 0; session < SESSIONS; session++)
    life_new(session, session % 8, 1, 1'(session), shared_id, ROUND_PRICE, 32'd1, REASON_NONE,
             $sformatf("new order of session %0d", session));
  for (int session = 0; session < SESSIONS; session++)
    life_new(session, session % 8, 2, 1'(session), shared_id, ROUND_PRICE, 32'd1,
             REASON_DUPLICATE, $sformatf("duplicate of session %0d on another instrument", session));
  round_quiet();

  // Fields that match an entry only in their low bits name no entry.
  foreach (aliased[index]) begin
    int unsigned session;
    session = aliased[index];
    void'(send_fill(session + SESSIONS, session % 8, 1, shared_id, ROUND_PRICE, 32'd1));
    void'(send_fill(session + 4 * SESSIONS, session % 8, 1, shared_id, ROUND_PRICE, 32'd1));
    void'(send_fill(session, session % 8 + ACCOUNTS, 1, shared_id, ROUND_PRICE, 32'd1));
    void'(send_fill(session, session % 8 + 65_536 - ACCOUNTS, 1, shared_id, ROUND_PRICE, 32'd1));
    void'(send_fill(session, session % 8, 1 + INSTRUMENTS, shared_id, ROUND_PRICE, 32'd1));
    void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, session, (session + 1) % 8, 1, shared_id));
  end
  round_quiet();
  if (model.unknown_reports() != 18)
    tb_error($sformatf("model counts %0d unknown reports, expected 18", model.unknown_reports()));

  // Cancels from every session with the other side field, then reuse of the id after the acks.
  for (int session = 0; session < SESSIONS; session++)
    life_cancel(session, session % 8, 1, ~1'(session), shared_id, REASON_NONE,
                $sformatf("cancel of session %0d with the other side field", session));
  round_quiet();
  for (int session = 0; session < SESSIONS; session++)
    void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, session, session % 8, 1, shared_id));
  round_quiet();
  for (int session = 0; session < SESSIONS; session++)
    life_new(session, session % 8, 2, 1'(session), shared_id, ROUND_PRICE, 32'd1, REASON_NONE,
             $sformatf("id of session %0d reused after its cancel ack", session));
  round_quiet();

  // ANSWERS TO ANOTHER REQUEST
  // Account 2 has a long limit of 10 on instrument 1, where sessions 2, 10, 18 and 26 left no
  // open quantity.
  first = life_id();
  life_new(3, 2, 1, 1'b0, first, ROUND_PRICE, 32'd10, REASON_NONE, "buy of 10 at the long limit");
  round_quiet();
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit");
  round_quiet();
  // An ack that answers a replace takes the carried terms even with no replace pending.
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 3, 2, 1, first, ROUND_PRICE - 10, 32'd4));
  round_quiet();
  second = life_id();
  life_new(3, 2, 1, 1'b0, second, ROUND_PRICE, 32'd6, REASON_NONE,
           "buy of 6 into what an unasked replace ack released");
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit after the unasked replace ack");
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_CANCEL, 3, 2, 1, first));
  void'(send_answer(REPORT_REJECT, ORDER_CANCEL, 3, 2, 1, first));
  void'(send_answer(REPORT_ACK, ORDER_NEW, 3, 2, 1, first));
  void'(send_answer(REPORT_ACK, ORDER_NEW, 3, 2, 1, first));
  round_quiet();
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit after answers that change nothing");
  life_replace(3, 2, 1, 1'b0, first, ROUND_PRICE, 32'd2, REASON_NONE, "replace down to 2");
  round_quiet();
  // An exchange reject of the new order closes the entry with its replace pending.
  void'(send_answer(REPORT_REJECT, ORDER_NEW, 3, 2, 1, first));
  round_quiet();
  third = life_id();
  life_new(3, 2, 1, 1'b0, third, ROUND_PRICE, 32'd4, REASON_NONE,
           "buy of 4 after the reject of a new order with a replace pending");
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit after that reject");
  round_quiet();

  // LATE REPORTS OF A CLOSED ORDER
  void'(send_fill(3, 2, 1, first, ROUND_PRICE, 32'd1));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 3, 2, 1, first));
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 3, 2, 1, first, ROUND_PRICE, 32'd1));
  round_quiet();
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit after late reports of a closed order");
  life_cancel(3, 2, 1, 1'b0, first, REASON_UNKNOWN_ORDER, "cancel of a closed order");
  life_replace(3, 2, 1, 1'b0, first, ROUND_PRICE, 32'd1, REASON_UNKNOWN_ORDER,
               "replace of a closed order");
  round_quiet();

  // A reject of a replace that was never asked takes its terms, and a quantity of 0 closes.
  void'(send_answer(REPORT_REJECT, ORDER_REPLACE, 3, 2, 1, second, ROUND_PRICE, 32'd0));
  round_quiet();
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd6, REASON_NONE,
           "buy of 6 after an unasked replace reject of quantity 0");
  round_quiet();
  // A cancel ack answering a new order and an unsolicited cancel answering a replace still close.
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_NEW, 3, 2, 1, third));
  round_quiet();
  cancelled = life_id();
  life_new(3, 2, 1, 1'b0, cancelled, ROUND_PRICE, 32'd4, REASON_NONE,
           "buy of 4 after a cancel ack answering a new order");
  life_cancel(3, 2, 1, 1'b0, cancelled, REASON_NONE, "cancel of the buy of 4");
  life_cancel(3, 2, 1, 1'b0, cancelled, REASON_CANCEL_PENDING, "second cancel of the buy of 4");
  life_replace(3, 2, 1, 1'b0, cancelled, ROUND_PRICE, 32'd1, REASON_CANCEL_PENDING,
               "replace behind a cancel");
  round_quiet();
  // A full fill closes an entry with a cancel pending, and the cancel ack behind it is unknown.
  void'(send_fill(3, 2, 1, cancelled, ROUND_PRICE, 32'd4, 1'b1, ORDER_CANCEL));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 3, 2, 1, cancelled));
  void'(send_answer(REPORT_UNSOLICITED, ORDER_REPLACE, 3, 2, 1, cancelled));
  round_quiet();
  life_new(3, 2, 1, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_LONG_LIMIT,
           "buy one past the long limit on net 4 with 6 open");
  life_new(3, 2, 1, 1'b1, life_id(), ROUND_PRICE, 32'd14, REASON_NONE,
           "sale of 14 on net 4, at the short limit");
  round_quiet();

  // FILL REPORTS BY QUANTITY
  // A full fill below the live leaves leaves the entry open, a fill of 0 changes nothing, and a
  // partial fill of the whole leaves closes it.
  first = life_id();
  life_new(4, 4, 1, 1'b0, first, ROUND_PRICE, 32'd10, REASON_NONE, "buy of 10 for the fills");
  second = life_id();
  life_new(4, 4, 1, 1'b1, second, ROUND_PRICE, 32'd5, REASON_NONE, "sale of 5 for the fills");
  round_quiet();
  void'(send_fill(4, 4, 1, first, ROUND_PRICE, 32'd4, 1'b1));
  void'(send_fill(4, 4, 1, first, ROUND_PRICE, 32'd0));
  void'(send_fill(4, 4, 1, first, ROUND_PRICE, 32'd0, 1'b1));
  void'(send_fill(4, 4, 1, second, ROUND_PRICE, 32'd5));
  round_quiet();
  life_replace(4, 4, 1, 1'b0, first, ROUND_PRICE, 32'd6, REASON_NONE,
               "replace after a full fill of 4 of 10 and fills of 0");
  life_cancel(4, 4, 1, 1'b1, second, REASON_UNKNOWN_ORDER,
              "cancel after a partial fill of the whole sale");
  round_quiet();
  void'(send_fill(4, 4, 1, first, ROUND_PRICE, 32'd6, 1'b1, ORDER_REPLACE));
  void'(send_fill(4, 4, 1, first, ROUND_PRICE, 32'd0, 1'b1, ORDER_REPLACE));
  void'(send_fill(4, 4, 1, first, ROUND_PRICE, 32'd1, 1'b0, ORDER_REPLACE));
  round_quiet();
  life_cancel(4, 4, 1, 1'b0, first, REASON_NONE,
              "cancel of an entry filled to 0 and overfilled with its replace pending");
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 4, 4, 1, first, ROUND_PRICE, 32'd0));
  round_quiet();
  life_cancel(4, 4, 1, 1'b0, first, REASON_UNKNOWN_ORDER,
              "cancel after a replace ack of quantity 0");
  round_settle();
  round_read_position(2, 1, "position after the unasked answers");
  round_read_position(4, 1, "position after the fills by quantity");
  round_finish();
endtask

// KEYS AND WRITTEN ROWS
// Keys of all zeros and all ones on empty and used tables, an instrument row made invalid under an
// open order, an entry written through the table window with an instrument field past the
// instrument count, and credit sums written to within a few hundred of 2^96.
task automatic test_lifecycle_keys();
  instrument_row_t instrument;
  account_row_t row;
  order_entry_t entry;
  account_state_t state;
  logic [1:0] resp;
  logic [63:0] wide_id = 64'h0000_0abc_0000_0001;
  logic [63:0] on_invalid, credit_buy;

  start_gate();
  start_of_day(1, 8, 1);
  round_configure_begin();
  set_session(5, 1'b1, 32'hffff_ffff, 16'hffff);
  set_session(30, 1'b1, 32'hffff_ffff, 16'hffff);
  set_session(31, 1'b1, 32'hffff_ffff, 16'hffff);
  commit_and_drain();
  round_instrument(1);
  load_instrument(3, make_instrument(24'd7, 32'd1, 32'd1));
  load_reference(3, ROUND_PRICE, tod_ns);
  instrument = make_instrument(24'd1, 32'd1, 32'd1);
  instrument.short_sell_restricted = 8'hff;
  load_instrument(5, instrument);
  load_reference(5, ROUND_PRICE, tod_ns);
  row = make_account(3'd5);
  row.credit_limit = LIFE_CREDIT_TOP - 96'd1;
  load_account(5, row);

  // WRITTEN ROWS
  // Session 5 holds a buy of 10 on instrument 300 at 100 with U = 7, as if priced when the
  // instrument existed. Accounts 4 and 5 use 2^96 - 301 of credit.
  entry = '0;
  entry.valid = 1'b1;
  entry.session = SESSION_INDEX_WIDTH'(5);
  entry.client_order_id = wide_id;
  entry.account = 16'd6;
  entry.instrument = 16'(LIFE_WIDE_INSTRUMENT);
  entry.live.price = ROUND_PRICE;
  entry.live.leaves = 32'd10;
  entry.live.unit_notional = 64'd7;
  entry.live.open_notional = 96'd70;
  table_write(TABLE_OPEN_ORDER, erd_model_pkg::open_set_of(SESSION_INDEX_WIDTH'(5), wide_id),
              image_t'(entry), resp);
  if (resp !== RESP_OKAY) tb_error("open-order write refused");
  life_write_position(6, LIFE_WIDE_INSTRUMENT, 0, 48'd0, 48'd10, 48'd0);
  state = '0;
  state.open_notional = 96'd70;
  table_write(TABLE_ACCOUNT_STATE, 6, image_t'(state), resp);
  if (resp !== RESP_OKAY) tb_error("account state 6 write refused");
  state = '0;
  state.open_notional = LIFE_CREDIT_HALF;
  state.executed_notional = LIFE_CREDIT_HALF - 96'd301;
  table_write(TABLE_ACCOUNT_STATE, 4, image_t'(state), resp);
  if (resp !== RESP_OKAY) tb_error("account state 4 write refused");
  table_write(TABLE_ACCOUNT_STATE, 5, image_t'(state), resp);
  if (resp !== RESP_OKAY) tb_error("account state 5 write refused");
  round_configure_end();

  // KEYS OF ALL ZEROS AND ALL ONES
  life_cancel(0, 0, 0, 1'b0, 64'd0, REASON_UNKNOWN_ORDER, "cancel of id 0 on an empty table");
  life_replace(0, 0, 0, 1'b0, 64'd0, good_price(0), 32'd1, REASON_UNKNOWN_ORDER,
               "replace of id 0 on an empty table");
  void'(send_fill(0, 0, 0, 64'd0, good_price(0), 32'd1));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, 0, 0, 64'd0));
  void'(send_fill(31, 7, 1, LIFE_ID_TOP, ROUND_PRICE, 32'd1));
  round_quiet();
  life_new(0, 0, 0, 1'b0, 64'd0, good_price(0), 32'd1, REASON_NONE,
           "new order with every key field 0");
  life_new(0, 0, 0, 1'b0, 64'd0, good_price(0), 32'd1, REASON_DUPLICATE, "duplicate of id 0");
  life_new(31, 7, 1, 1'b1, LIFE_ID_TOP, ROUND_PRICE, 32'd1, REASON_NONE,
           "sale of session 31 with id 2^64 - 1");
  life_new(31, 7, 1, 1'b1, LIFE_ID_TOP, ROUND_PRICE, 32'd1, REASON_DUPLICATE,
           "duplicate of id 2^64 - 1");
  life_new(30, 7, 1, 1'b1, LIFE_ID_TOP, ROUND_PRICE, 32'd1, REASON_NONE,
           "sale of session 30 with id 2^64 - 1");
  round_quiet();
  void'(send_fill(0, 0, 0, 64'd0, good_price(0), 32'd1, 1'b1));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 31, 7, 1, LIFE_ID_TOP));
  round_quiet();
  life_cancel(31, 7, 1, 1'b1, LIFE_ID_TOP, REASON_UNKNOWN_ORDER, "cancel of a closed id 2^64 - 1");
  life_cancel(30, 7, 1, 1'b1, LIFE_ID_TOP, REASON_NONE, "cancel of session 30 with id 2^64 - 1");
  life_new(0, 0, 0, 1'b1, 64'd0, good_price(0), 32'd1, REASON_NONE, "id 0 reused after its fill");
  round_quiet();

  // Price and quantity of a cancel are ignored, and so is a missing reference.
  void'(send_reference(0, 0, 1'b1));
  round_quiet();
  round_expect(send_order(make_order_beat0(ORDER_CANCEL, SIDE_SELL, 8'd0, 16'd0, 16'd0, 64'd0),
                          make_order_beat1(good_price(0) + 1, 32'd0)), REASON_NONE,
               "cancel of quantity 0 at an unaligned price without a reference");
  life_replace(0, 0, 0, 1'b1, 64'd0, good_price(0), 32'd1, REASON_REF_MISSING,
               "replace without a reference behind a cancel");
  round_quiet();

  // SHORT-SELL RESTRICTION ON THE ENTRY'S SIDE
  // Instrument 5 is short-sell restricted for every class.
  on_invalid = life_id();
  life_new(0, 7, 5, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_SHORT_SELL_RESTRICTED,
           "short sale on a flat position");
  life_new(0, 7, 5, 1'b0, on_invalid, ROUND_PRICE, 32'd3, REASON_NONE, "buy of 3");
  round_quiet();
  void'(send_fill(0, 7, 5, on_invalid, ROUND_PRICE, 32'd3, 1'b1));
  round_quiet();
  on_invalid = life_id();
  life_new(0, 7, 5, 1'b1, on_invalid, ROUND_PRICE, 32'd3, REASON_NONE, "sale of the long 3");
  life_replace(0, 7, 5, 1'b0, on_invalid, ROUND_PRICE, 32'd4, REASON_SHORT_SELL_RESTRICTED,
               "replace of the sale up by 1, side field buy");
  life_replace(0, 7, 5, 1'b0, on_invalid, ROUND_PRICE, 32'd2, REASON_NONE,
               "replace of the sale down by 1, side field buy");
  round_quiet();

  // AN INSTRUMENT ROW MADE INVALID UNDER AN OPEN ORDER
  // Reports take the multiplier of the row without its valid bit.
  on_invalid = life_id();
  life_new(0, 2, 3, 1'b0, on_invalid, ROUND_PRICE, 32'd10, REASON_NONE, "buy of 10 on instrument 3");
  round_quiet();
  round_configure_begin();
  instrument = make_instrument(24'd11, 32'd1, 32'd1);
  instrument.valid = 1'b0;
  load_instrument(3, instrument);
  round_configure_end();
  life_new(0, 2, 3, 1'b0, life_id(), ROUND_PRICE, 32'd1, REASON_UNKNOWN_INSTRUMENT,
           "new order on the invalid instrument");
  life_cancel(0, 2, 3, 1'b0, on_invalid, REASON_UNKNOWN_INSTRUMENT,
              "cancel of an order on the invalid instrument");
  round_quiet();
  void'(send_fill(0, 2, 3, on_invalid, ROUND_PRICE, 32'd4));
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 0, 2, 3, on_invalid, 40'sd50, 32'd6));

  // AN ENTRY PAST THE INSTRUMENT COUNT
  // Its multiplier is 0, so a fill adds no executed notional and an ack gives U = 0.
  void'(send_fill(5, 6, LIFE_WIDE_INSTRUMENT, wide_id, ROUND_PRICE, 32'd4));
  round_quiet();
  void'(send_answer(REPORT_ACK, ORDER_REPLACE, 5, 6, LIFE_WIDE_INSTRUMENT, wide_id, 40'sd200,
                    32'd6));
  round_quiet();
  life_cancel(5, 6, LIFE_WIDE_INSTRUMENT, 1'b0, wide_id, REASON_UNKNOWN_INSTRUMENT,
              "cancel of the entry past the instrument count");

  // CREDIT SUMS AT 2^96
  credit_buy = life_id();
  life_new(0, 4, 1, 1'b0, credit_buy, ROUND_PRICE, 32'd3, REASON_NONE,
           "buy of 300 to a credit sum of 2^96 - 1");
  life_new(0, 4, 1, 1'b0, life_id(), 40'sd1, 32'd1, REASON_CREDIT_OVERFLOW,
           "buy of 1 to a credit sum of 2^96");
  life_new(0, 5, 1, 1'b0, life_id(), ROUND_PRICE, 32'd3, REASON_CREDIT_LIMIT,
           "buy of 300 to 2^96 - 1, one past a limit of 2^96 - 2");
  life_new(0, 5, 1, 1'b0, life_id(), 40'sd1, 32'd299, REASON_NONE,
           "buy of 299 at 1 to 2^96 - 2, at the limit");
  life_new(0, 5, 1, 1'b0, life_id(), 40'sd1, 32'd1, REASON_CREDIT_LIMIT,
           "buy of 1 to 2^96 - 1, one past the limit");
  life_new(0, 5, 1, 1'b0, life_id(), 40'sd1, 32'd2, REASON_CREDIT_OVERFLOW,
           "buy of 2 to 2^96");
  round_quiet();
  // An overfill takes the sum past 2^96, and the figure saturates at 2^96 - 1.
  void'(send_fill(0, 4, 1, credit_buy, ROUND_PRICE, 32'd8, 1'b1));
  round_quiet();
  life_new(0, 4, 1, 1'b0, life_id(), 40'sd1, 32'd1, REASON_CREDIT_OVERFLOW,
           "buy of 1 with the credit sum past 2^96");
  life_new(0, 4, 1, 1'b1, life_id(), ROUND_PRICE, 32'd1, REASON_CREDIT_OVERFLOW,
           "sale of 1 with the credit sum past 2^96");
  round_settle();
  round_read_order(0, on_invalid, "entry filled and acked on the invalid instrument");
  round_read_account(2, "account of the invalid instrument");
  round_read_order(5, wide_id, "entry past the instrument count");
  round_read_position(6, LIFE_WIDE_INSTRUMENT, "position past the instrument count");
  round_read_account(6, "account of the entry past the instrument count");
  round_read_account(4, "account with an overfill past 2^96");
  round_finish();
endtask
