localparam string RULE_TESTS[3] = '{"replace_collar_side", "position_range", "read_meets_write"};

function automatic bit rule_test_known(string name);
  foreach (RULE_TESTS[index]) if (RULE_TESTS[index] == name) return 1'b1;
  return 1'b0;
endfunction

function automatic bit rule_test_selected();
  string requested;
  if (!$value$plusargs("TEST=%s", requested)) return 1'b0;
  return rule_test_known(requested);
endfunction

task automatic run_rule_test();
  string requested;
  void'($value$plusargs("TEST=%s", requested));
  case (requested)
    "replace_collar_side": test_replace_collar_side();
    "position_range": test_position_range();
    "read_meets_write": test_read_meets_write();
    default: ;
  endcase
endtask

// REPLACE COLLAR SIDE
// Instrument 1 has a collar of 3 increments above and 8 below a reference of 100, instrument 2 one
// of 50 bps above and 200 bps below a reference of 10,000 (bounds of 50 and 200 increments).
localparam int unsigned SIDE_STEP_INSTRUMENT = 1;
localparam int unsigned SIDE_BPS_INSTRUMENT = 2;
localparam logic signed [PRICE_WIDTH-1:0] SIDE_BPS_REFERENCE = 40'sd10_000;
localparam int unsigned SIDE_OPEN_ACCOUNT = 1;
localparam int unsigned SIDE_LIMIT_ACCOUNT = 2;  // long and short limits of 10
localparam logic [31:0] SIDE_QUANTITY = 32'd8;

typedef struct {
  int unsigned instrument;
  bit entry_sell;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [7:0] reason;
} side_case_t;

// A new order on one side, then a replace of it with the other side field at the given price.
// With the quantity kept, only the static checks of the replace can refuse it.
task automatic side_replace_case(side_case_t side_case, int unsigned account,
                                 logic [31:0] quantity, output logic [63:0] id);
  logic signed [PRICE_WIDTH-1:0] entry_price;
  string what;

  entry_price = side_case.instrument == SIDE_BPS_INSTRUMENT ? SIDE_BPS_REFERENCE : ROUND_PRICE;
  what = $sformatf(
      "%s entry on instrument %0d, replace marked %s at %0d",
      side_case.entry_sell ? "sell" : "buy",
      side_case.instrument,
      side_case.entry_sell ? "buy" : "sell",
      longint'(side_case.price)
  );
  id = round_fresh_id();
  round_expect(round_new(account, side_case.instrument, side_case.entry_sell, id, SIDE_QUANTITY, 0,
                         entry_price), REASON_NONE, {what, ", new order"});
  round_quiet();
  round_expect(round_replace(account, side_case.instrument, !side_case.entry_sell, id, quantity, 0,
                             side_case.price), side_case.reason, {what, ", replace"});
  round_quiet();
endtask

task automatic test_replace_collar_side();
  instrument_row_t row;
  side_case_t cases[$];
  logic [63:0] ids[$];
  logic [63:0] id;

  start_gate();
  start_of_day(4, 4, 2);
  round_configure_begin();
  row = make_instrument(24'd1, 32'd1, 32'd1);
  row.collar_buy = 32'sd3;
  row.collar_sell = 32'sd8;
  load_instrument(SIDE_STEP_INSTRUMENT, row);
  load_reference(SIDE_STEP_INSTRUMENT, ROUND_PRICE, tod_ns);
  row = make_instrument(24'd1, 32'd1, 32'd1);
  row.collar_bps = 1'b1;
  row.collar_buy = 32'sd50;
  row.collar_sell = 32'sd200;
  load_instrument(SIDE_BPS_INSTRUMENT, row);
  load_reference(SIDE_BPS_INSTRUMENT, SIDE_BPS_REFERENCE, tod_ns);
  round_account(SIDE_OPEN_ACCOUNT, ROUND_NO_POSITION_LIMIT, ROUND_NO_CREDIT_LIMIT);
  round_account(SIDE_LIMIT_ACCOUNT, 48'd10, ROUND_NO_CREDIT_LIMIT);
  round_configure_end();

  // COLLAR ON THE REPLACE'S OWN SIDE FIELD
  cases = '{
      '{SIDE_STEP_INSTRUMENT, 1'b0, 40'sd104, REASON_NONE},
      '{SIDE_STEP_INSTRUMENT, 1'b0, 40'sd92, REASON_NONE},
      '{SIDE_STEP_INSTRUMENT, 1'b0, 40'sd91, REASON_COLLAR},
      '{SIDE_STEP_INSTRUMENT, 1'b1, 40'sd91, REASON_NONE},
      '{SIDE_STEP_INSTRUMENT, 1'b1, 40'sd103, REASON_NONE},
      '{SIDE_STEP_INSTRUMENT, 1'b1, 40'sd104, REASON_COLLAR},
      '{SIDE_BPS_INSTRUMENT, 1'b0, 40'sd10_100, REASON_NONE},
      '{SIDE_BPS_INSTRUMENT, 1'b0, 40'sd9_800, REASON_NONE},
      '{SIDE_BPS_INSTRUMENT, 1'b0, 40'sd9_799, REASON_COLLAR},
      '{SIDE_BPS_INSTRUMENT, 1'b1, 40'sd9_799, REASON_NONE},
      '{SIDE_BPS_INSTRUMENT, 1'b1, 40'sd10_050, REASON_NONE},
      '{SIDE_BPS_INSTRUMENT, 1'b1, 40'sd10_051, REASON_COLLAR}
  };
  foreach (cases[index]) begin
    side_replace_case(cases[index], SIDE_OPEN_ACCOUNT, SIDE_QUANTITY, id);
    ids.push_back(id);
  end

  // LIMITS ON THE ENTRY'S SIDE
  // Each replace passes the collar only on its own side field and then breaks the limit of the
  // entry's side by 2. On its own side it would pass.
  side_replace_case('{SIDE_STEP_INSTRUMENT, 1'b0, 40'sd104, REASON_LONG_LIMIT}, SIDE_LIMIT_ACCOUNT,
                    SIDE_QUANTITY + 32'd4, id);
  ids.push_back(id);
  side_replace_case('{SIDE_BPS_INSTRUMENT, 1'b1, 40'sd9_799, REASON_SHORT_LIMIT},
                    SIDE_LIMIT_ACCOUNT, SIDE_QUANTITY + 32'd4, id);
  ids.push_back(id);

  // READ-BACK
  round_settle();
  foreach (ids[index]) round_read_order(ROUND_SESSION, ids[index], "replace with the other side");
  round_read_position(SIDE_LIMIT_ACCOUNT, SIDE_STEP_INSTRUMENT, "limit account, step collar");
  round_read_position(SIDE_LIMIT_ACCOUNT, SIDE_BPS_INSTRUMENT, "limit account, bps collar");
  round_close_all();
  round_finish();
endtask

// POSITION RANGE
// Every key of the test has an empty position set of its own, so its row is way 0. The account's
// limits of 2^48 - 1 are read as 2^47 - 1 long and 2^47 short.
localparam int unsigned RANGE_ACCOUNT = 1;
localparam int unsigned RANGE_KEYS = 8;
localparam logic [47:0] RANGE_NET_TOP = 48'h7fff_ffff_ffff;
localparam logic [47:0] RANGE_NET_BOTTOM = 48'h8000_0000_0000;
localparam logic [47:0] RANGE_OPEN_TOP = 48'hffff_ffff_ffff;

int unsigned range_instruments[RANGE_KEYS];

task automatic range_pick_instruments();
  bit used[int unsigned];
  int unsigned instrument;
  int unsigned set;
  instrument = 1;
  for (int unsigned key = 0; key < RANGE_KEYS; key++) begin
    set = erd_model_pkg::position_set_of(16'(RANGE_ACCOUNT), 16'(instrument));
    while (used.exists(set)) begin
      instrument++;
      set = erd_model_pkg::position_set_of(16'(RANGE_ACCOUNT), 16'(instrument));
    end
    used[set] = 1'b1;
    range_instruments[key] = instrument;
    round_instrument(instrument);
    instrument++;
  end
endtask

// A report, and an order of the same position later in the same window, which must see the
// limited values that the report left.
task automatic range_report_then_order(logic [7:0] report_type, logic [7:0] request,
                                       int unsigned key, logic [63:0] id, logic [31:0] fill,
                                       bit sell, logic [31:0] quantity, logic [7:0] reason,
                                       string what);
  longint unsigned window_start;
  longint unsigned report_cycle;
  longint unsigned order_cycle;
  int report_tag;
  int order_tag;

  @(posedge clk);
  window_start = round_window_at(8);
  round_cycles(ROUND_REPORT_FIRST, window_start, report_cycle, order_cycle);
  report_tag = round_report(report_type, request, RANGE_ACCOUNT, range_instruments[key], id, fill,
                            report_cycle);
  order_tag = round_new(RANGE_ACCOUNT, range_instruments[key], sell, round_fresh_id(), quantity,
                        order_cycle);
  round_expect(order_tag, reason, what);
  round_check_taken(order_tag, report_tag, order_cycle, report_cycle, what);
  round_quiet();
endtask

task automatic test_position_range();
  logic [63:0] ids[RANGE_KEYS];

  start_gate();
  start_of_day(4, 4, 2);
  round_configure_begin();
  round_account(RANGE_ACCOUNT, RANGE_OPEN_TOP, ROUND_NO_CREDIT_LIMIT);
  range_pick_instruments();
  round_configure_end();

  // ENTRIES ON FLAT POSITIONS
  foreach (ids[key]) ids[key] = round_fresh_id();
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[0], 1'b0, ids[0], 32'd10), REASON_NONE,
               "buy of 10 to fill past the top");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[1], 1'b1, ids[1], 32'd10), REASON_NONE,
               "sale of 10 to fill past the bottom");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[2], 1'b0, ids[2], 32'd10), REASON_NONE,
               "buy of 10 to fill up to the top");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[3], 1'b0, ids[3], 32'd10), REASON_NONE,
               "buy of 10 to release below 0");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[4], 1'b1, ids[4], 32'd10), REASON_NONE,
               "sale of 10 to ack above 2^48 - 1");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[5], 1'b1, ids[5], 32'd10), REASON_NONE,
               "sale of 10 to overfill past the bottom");
  round_quiet();
  round_expect(round_replace(RANGE_ACCOUNT, range_instruments[4], 1'b1, ids[4], 32'd12),
               REASON_NONE, "replace of the sale up to 12");
  round_quiet();

  // ROWS NEAR THE ENDS OF THE RANGE
  round_configure_begin();
  life_write_position(RANGE_ACCOUNT, range_instruments[0], 0, RANGE_NET_TOP - 48'd4, 48'd10, 48'd0);
  life_write_position(RANGE_ACCOUNT, range_instruments[1], 0, RANGE_NET_BOTTOM + 48'd3, 48'd0,
                      48'd10);
  life_write_position(RANGE_ACCOUNT, range_instruments[2], 0, RANGE_NET_TOP - 48'd10, 48'd10,
                      48'd0);
  life_write_position(RANGE_ACCOUNT, range_instruments[3], 0, 48'd7, 48'd4, 48'd0);
  life_write_position(RANGE_ACCOUNT, range_instruments[4], 0, 48'd0, 48'd0, RANGE_OPEN_TOP - 48'd2);
  life_write_position(RANGE_ACCOUNT, range_instruments[5], 0, RANGE_NET_BOTTOM + 48'd30, 48'd0,
                      48'd10);
  life_write_position(RANGE_ACCOUNT, range_instruments[6], 0, RANGE_NET_TOP - 48'd9, 48'd0, 48'd0);
  life_write_position(RANGE_ACCOUNT, range_instruments[7], 0, RANGE_NET_BOTTOM + 48'd10, 48'd0,
                      48'd0);
  round_configure_end();

  // REPORTS ACROSS THE ENDS, EACH FOLLOWED IN ITS WINDOW BY AN ORDER
  // With a wrapped value in place of the limited one, each order would take the other verdict.
  range_report_then_order(REPORT_FULL_FILL, ORDER_NEW, 0, ids[0], 32'd10, 1'b0, 32'd1,
                          REASON_LONG_LIMIT, "fill of 10 on net 2^47 - 5, then a buy of 1");
  range_report_then_order(REPORT_FULL_FILL, ORDER_NEW, 1, ids[1], 32'd10, 1'b1, 32'd1,
                          REASON_SHORT_LIMIT, "fill of 10 on net -2^47 + 3, then a sale of 1");
  void'(round_report(REPORT_PARTIAL_FILL, ORDER_NEW, RANGE_ACCOUNT, range_instruments[2], ids[2],
                     32'd4));
  round_quiet();
  range_report_then_order(REPORT_FULL_FILL, ORDER_NEW, 2, ids[2], 32'd6, 1'b0, 32'd1,
                          REASON_LONG_LIMIT, "fill of 6 up to net 2^47 - 1, then a buy of 1");
  range_report_then_order(REPORT_CANCEL_ACK, ORDER_CANCEL, 3, ids[3], 32'd0, 1'b0, 32'd1,
                          REASON_NONE, "release of 10 from open buy 4, then a buy of 1");
  range_report_then_order(REPORT_ACK, ORDER_REPLACE, 4, ids[4], 32'd20, 1'b1, 32'd1,
                          REASON_SHORT_LIMIT,
                          "replace ack of 20 on open sell 2^48 - 3, then a sale of 1");
  range_report_then_order(REPORT_FULL_FILL, ORDER_NEW, 5, ids[5], 32'd50, 1'b1, 32'd1,
                          REASON_SHORT_LIMIT, "overfill of 50 on net -2^47 + 30, then a sale of 1");

  // LIMITS ABOVE THE NET RANGE
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[6], 1'b0, round_fresh_id(), 32'd9),
               REASON_NONE, "buy of 9 on net 2^47 - 10, up to 2^47 - 1");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[6], 1'b0, round_fresh_id(), 32'd1),
               REASON_LONG_LIMIT, "buy of 1 past 2^47 - 1 under a long limit of 2^48 - 1");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[7], 1'b1, round_fresh_id(), 32'd10),
               REASON_NONE, "sale of 10 on net -2^47 + 10, up to 2^47");
  round_expect(round_new(RANGE_ACCOUNT, range_instruments[7], 1'b1, round_fresh_id(), 32'd1),
               REASON_SHORT_LIMIT, "sale of 1 past 2^47 under a short limit of 2^48 - 1");

  // READ-BACK
  round_settle();
  for (int unsigned key = 0; key < RANGE_KEYS; key++)
    round_read_position(RANGE_ACCOUNT, range_instruments[key], $sformatf("position key %0d", key));
  round_read_account(RANGE_ACCOUNT, "range account");
  round_close_all();
  round_finish();
endtask

// A READ MEETING A WRITE
// The write's address and data wait two cycles, so that the read can be taken from one cycle
// before the write's acceptance to two cycles after it.
localparam int unsigned MEET_WRITE_DELAY = 2;
localparam int MEET_OFFSETS[4] = '{-1, 0, 1, 2};
localparam int unsigned MEET_KILLED_ACCOUNT = 3;
localparam int unsigned MEET_OTHER_ACCOUNT = 5;
localparam int unsigned MEET_SESSION = 20;

task automatic meet_case(logic [REG_ADDR_WIDTH-1:0] write_addr, logic [31:0] old_value,
                         logic [31:0] new_value, logic [REG_ADDR_WIDTH-1:0] read_addr,
                         logic [31:0] old_read, logic [31:0] new_read, int offset, string what);
  longint unsigned accepted;
  longint unsigned read_taken;
  logic [31:0] data;
  logic [31:0] expected;
  logic [1:0] resp;

  reg_write(write_addr, old_value);
  wait_cycles(PHASES);
  @(posedge clk);
  fork
    begin
      u_axil.aw_delay_fixed = int'(MEET_WRITE_DELAY);
      u_axil.w_delay_fixed  = int'(MEET_WRITE_DELAY);
      u_axil.write(write_addr, new_value, resp, accepted);
    end
    begin
      wait_cycles(32'(int'(MEET_WRITE_DELAY) + offset));
      reg_read(read_addr, data);
    end
    begin
      do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
      read_taken = cycle;
    end
  join
  u_axil.aw_delay_fixed = -1;
  u_axil.w_delay_fixed  = -1;

  if (longint'(read_taken) - longint'(accepted) != longint'(offset))
    tb_error($sformatf(
             "%s: read taken at %0d, write accepted at %0d, wanted offset %0d",
             what,
             read_taken,
             accepted,
             offset
             ));
  expected = offset >= 1 ? new_read : old_read;
  if (data !== expected)
    tb_error($sformatf(
             "%s, read %0d cycles after the write: %08h, expected %08h",
             what,
             offset,
             data,
             expected
             ));
endtask

task automatic test_read_meets_write();
  logic [REG_ADDR_WIDTH-1:0] rate_addr;
  logic [REG_ADDR_WIDTH-1:0] data_addr;

  start_gate();
  start_of_day(4, 8, 2);
  rate_addr = REG_SESSION_CONFIG +
      REG_ADDR_WIDTH'(SESSION_CONFIG_STRIDE * MEET_SESSION + SESSION_CONFIG_RATE);
  data_addr = REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * 3);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(MEET_KILLED_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);

  // ONE REGISTER, READ AROUND ITS WRITE
  foreach (MEET_OFFSETS[index]) begin
    int offset;
    offset = MEET_OFFSETS[index];
    meet_case(data_addr, 32'h1111_0000, 32'h2222_0000 | 32'(index), data_addr, 32'h1111_0000,
              32'h2222_0000 | 32'(index), offset, "TABLE_DATA word 3");
    meet_case(REG_TABLE_ROW, 32'h0100_0005, 32'h0200_0009, REG_TABLE_ROW, 32'h0100_0005,
              32'h0200_0009, offset, "TABLE_ROW");
    meet_case(REG_TABLE_SELECT, 32'd4, 32'd2, REG_TABLE_SELECT, 32'd4, 32'd2, offset,
              "TABLE_SELECT");
    meet_case(REG_REF_MAX_AGE_LO, 32'hffff_fff0, 32'h1234_5678, REG_REF_MAX_AGE_LO,
              32'hffff_fff0, 32'h1234_5678, offset, "REF_MAX_AGE_LO");
    meet_case(rate_addr, 32'h0000_0100, 32'h0003_0000, rate_addr, 32'h0000_0100, 32'h0003_0000,
              offset, "SESSION_CONFIG rate");
    meet_case(REG_CONTROL, 32'd0, 32'd1, REG_CONTROL, 32'd0, 32'd1, offset, "CONTROL");
    meet_case(REG_KILL_SESSION, 32'd0, 32'd1 << MEET_SESSION, REG_KILL_SESSION, 32'd0,
              32'd1 << MEET_SESSION, offset, "KILL_SESSION");
    meet_case(REG_KILL_GLOBAL, 32'd0, 32'd1, REG_KILL_GLOBAL, 32'd0, 32'd1, offset,
              "KILL_GLOBAL");
    meet_case(REG_KILL_ACCOUNT_INDEX, 32'(MEET_OTHER_ACCOUNT), 32'(MEET_KILLED_ACCOUNT),
              REG_KILL_ACCOUNT_INDEX, 32'(MEET_OTHER_ACCOUNT), 32'(MEET_KILLED_ACCOUNT), offset,
              "KILL_ACCOUNT_INDEX");

    // The read of KILL_ACCOUNT takes the index in force in its own cycle.
    meet_case(REG_KILL_ACCOUNT_INDEX, 32'(MEET_KILLED_ACCOUNT), 32'(MEET_OTHER_ACCOUNT),
              REG_KILL_ACCOUNT, 32'd1, 32'd0, offset, "KILL_ACCOUNT after an index write");
  end

  // RESTORE
  reg_write(REG_KILL_SESSION, 32'd0);
  reg_write(REG_KILL_GLOBAL, 32'd0);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(MEET_KILLED_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  reg_write(REG_CONTROL, 32'd1);
  wait_status_clear(STATUS_WALKING);
  for (int unsigned session = 0; session < 2; session++)
    void'(send_new(session, 1, 1, 1'b0, 64'd77_000 + 64'(session), good_price(1),
                   good_quantity(1, 1)));
  drain();
  final_checks();
endtask
