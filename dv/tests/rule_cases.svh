localparam string RULE_TESTS[1] = '{"replace_collar_side"};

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
