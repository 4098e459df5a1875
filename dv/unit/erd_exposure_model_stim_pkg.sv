package erd_exposure_model_stim_pkg;
  import erd_pkg::*;
  import erd_exposure_model_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off DECLFILENAME */

  // FIXED CONFIGURATION
  localparam int ACCOUNT_POSITION = 1;  // long 100, short 50, class 1
  localparam int ACCOUNT_CREDIT = 2;  // credit 1000
  localparam int ACCOUNT_OVERFLOW = 3;  // credit 2^96 - 1
  localparam int ACCOUNT_BUCKET = 4;  // burst 2, one token per 1024 ns
  localparam int ACCOUNT_SET_FULL = 5;
  localparam int ACCOUNT_SATURATION = 6;
  localparam int ACCOUNT_REPLACE = 7;  // long 16, credit 750, class 1
  localparam int ACCOUNT_WRAP = 8;  // as ACCOUNT_BUCKET
  localparam int ACCOUNT_WRITTEN = 9;  // long 100, burst 5, no refill
  localparam int ACCOUNT_LANES = 10;  // long 10000, credit 10000
  localparam int ACCOUNT_RANDOM_FIRST = 16;
  localparam int ACCOUNT_RANDOM_COUNT = 6;
  localparam int ACCOUNT_RANDOM_TIGHT = 2;  // the last ones, with credit limits that bind often
  localparam int ACCOUNT_INVALID = 62;

  localparam int INSTRUMENT_PLAIN = 1;  // multiplier 1
  localparam int INSTRUMENT_TEN = 2;  // multiplier 10
  localparam int INSTRUMENT_SSR = 3;  // multiplier 1, short-sell restricted for class 1
  localparam int INSTRUMENT_WIDE = 4;  // multiplier 2^24 - 1
  // Random positions spread over the sets: 32, 33, 40 and 41 fold to 2, 3, 10 and 11.
  localparam int INSTRUMENT_RANDOM_COUNT = 4;
  localparam int INSTRUMENT_RANDOM[INSTRUMENT_RANDOM_COUNT] = '{32, 33, 40, 41};
  localparam int INSTRUMENT_SPARE_FIRST = 64;  // multiplier 1 + (i mod 7)

  localparam int CREDIT_RESET_WINDOWS = 200;

  localparam int SESSION_DIRECTED = 1;
  localparam int SESSION_SET_FULL = 2;
  localparam int RANDOM_SESSIONS = 4;

  localparam logic [MULTIPLIER_WIDTH-1:0] MULTIPLIER_MAX = '1;
  localparam logic [RATE_WIDTH-1:0] RATE_FAST = '1;  // just under one token per ns
  localparam logic [RATE_WIDTH-1:0] RATE_1024_NS = RATE_WIDTH'(1) << 22;  // one token per 1024 ns
  localparam logic [POSITION_WIDTH-1:0] POSITION_LIMIT_MAX = '1;
  localparam logic [NOTIONAL_WIDTH-1:0] CREDIT_LIMIT_MAX = '1;
  localparam logic signed [PRICE_WIDTH-1:0] PRICE_MOST_NEGATIVE = {
    1'b1, {(PRICE_WIDTH - 1) {1'b0}}
  };
  localparam logic [TOD_WIDTH-1:0] TOD_START = 64'd1_000_000;
  localparam logic [TOD_WIDTH-1:0] TOD_PER_WINDOW = 64'd10;
  localparam wide_t WIDE_MULTIPLIER = (wide_t'(1) << 24) - 1;
  localparam wide_t ALL_96 = (wide_t'(1) << 96) - 1;
  localparam logic [TOKEN_WIDTH-1:0] TOKEN = TOKEN_WIDTH'(1) << TOKEN_FRACTION_WIDTH;
  localparam logic [TOKEN_WIDTH-1:0] TOKEN_SHORT = TOKEN - (TOKEN_WIDTH'(1) << 22);

  localparam int SCENARIOS = 14;

  // STEPS
  typedef enum logic [1:0] {
    STEP_ORDER,
    STEP_REPORT,
    STEP_ACCESS,  // position or account state row, read or write, in the report lane
    STEP_IDLE
  } step_kind_e;

  typedef struct {
    step_kind_e kind;
    bit same_window;  // shares the window of the step before
    lane_t record;
    reason_e static_reason;
    bit session_rate;
    bit hand_given;
    reason_e hand_reason;  // worked from the rules by hand
    logic [TABLE_DATA_WORDS*32-1:0] write_row;
    string label;
  } step_t;

  function automatic account_row_t account_row(input int account_class, input longint long_limit,
                                               input longint short_limit,
                                               input logic [NOTIONAL_WIDTH-1:0] credit_limit,
                                               input int burst, input logic [RATE_WIDTH-1:0] rate);
    account_row_t row = '0;
    row.valid = 1'b1;
    row.account_class = ACCOUNT_CLASS_WIDTH'(account_class);
    row.max_quantity = '1;
    row.max_notional = '1;
    row.long_limit = POSITION_WIDTH'(long_limit);
    row.short_limit = POSITION_WIDTH'(short_limit);
    row.credit_limit = credit_limit;
    row.burst = BURST_WIDTH'(burst);
    row.rate = rate;
    return row;
  endfunction

  function automatic instrument_row_t instrument_row(input logic [MULTIPLIER_WIDTH-1:0] multiplier,
                                                     input logic [7:0] short_sell);
    instrument_row_t row = '0;
    row.valid = 1'b1;
    row.multiplier = multiplier;
    row.tick_size = 32'd1;
    row.tick_recip = TICK_RECIP_WIDTH'(1) << TICK_RECIP_SHIFT;
    row.lot_size = 32'd1;
    row.lot_recip = LOT_RECIP_WIDTH'(1) << LOT_RECIP_SHIFT;
    row.short_sell_restricted = short_sell;
    return row;
  endfunction

  // Loads the configuration every test uses, random rows from the current seed.
  function automatic void configure(erd_exposure_model model);
    longint big = longint'(POSITION_LIMIT_MAX);
    model.accounts[ACCOUNT_POSITION] = account_row(1, 100, 50, CREDIT_LIMIT_MAX, 1000, RATE_FAST);
    model.accounts[ACCOUNT_CREDIT] = account_row(0, big, big, 96'd1000, 1000, RATE_FAST);
    model.accounts[ACCOUNT_OVERFLOW] = account_row(0, big, big, CREDIT_LIMIT_MAX, 1000, RATE_FAST);
    model.accounts[ACCOUNT_BUCKET] = account_row(0, big, big, CREDIT_LIMIT_MAX, 2, RATE_1024_NS);
    model.accounts[ACCOUNT_SET_FULL] = account_row(0, big, big, CREDIT_LIMIT_MAX, 1000, RATE_FAST);
    model.accounts[ACCOUNT_SATURATION] =
        account_row(0, big, big, CREDIT_LIMIT_MAX, 1000, RATE_FAST);
    model.accounts[ACCOUNT_REPLACE] = account_row(1, 16, 1000, 96'd750, 1000, RATE_FAST);
    model.accounts[ACCOUNT_WRAP] = account_row(0, big, big, CREDIT_LIMIT_MAX, 2, RATE_1024_NS);
    model.accounts[ACCOUNT_WRITTEN] = account_row(0, 100, big, CREDIT_LIMIT_MAX, 5, '0);
    model.accounts[ACCOUNT_LANES] = account_row(0, 10_000, 10_000, 96'd10_000, 1000, RATE_FAST);
    for (int index = 0; index < ACCOUNT_RANDOM_COUNT; index++) begin
      bit tight = index >= ACCOUNT_RANDOM_COUNT - ACCOUNT_RANDOM_TIGHT;
      model.accounts[ACCOUNT_RANDOM_FIRST+index] = account_row(
          int'($urandom_range(
              0, ACCOUNT_CLASSES - 1
          )),
          longint'($urandom_range(
              100, 2000
          )),
          longint'($urandom_range(
              100, 2000
          )),
          tight ? NOTIONAL_WIDTH'($urandom_range(
              2_000_000, 6_000_000
          )) : NOTIONAL_WIDTH'($urandom_range(
              1_000_000, 10_000_000
          )) * 1000,
          int'($urandom_range(
              2, 8
          )),
          RATE_WIDTH'(32'hFFFF_FFFF / $urandom_range(
              8, 60))
      );
    end
    model.accounts[ACCOUNT_INVALID] = '0;

    model.instruments[INSTRUMENT_PLAIN] = instrument_row(24'd1, 8'h00);
    model.instruments[INSTRUMENT_TEN] = instrument_row(24'd10, 8'h00);
    model.instruments[INSTRUMENT_SSR] = instrument_row(24'd1, 8'h02);
    model.instruments[INSTRUMENT_WIDE] = instrument_row(MULTIPLIER_MAX, 8'h00);
    for (int index = 0; index < INSTRUMENT_RANDOM_COUNT; index++) begin
      model.instruments[INSTRUMENT_RANDOM[index]] = instrument_row(
          MULTIPLIER_WIDTH'($urandom_range(1, 40)), 8'($urandom() & $urandom() & $urandom()));
    end
    for (int instrument = INSTRUMENT_SPARE_FIRST; instrument < INSTRUMENTS; instrument++) begin
      model.instruments[instrument] = instrument_row(MULTIPLIER_WIDTH'(1 + instrument % 7), 8'h00);
    end
  endfunction

  // DIRECTED SCENARIOS
  // Every order carries the verdict worked by hand from the rules. A scenario is built against the
  // model state left by the ones before it.
  class erd_exposure_scenarios;
    step_t steps[$];
    erd_exposure_model model;
    logic [TOD_WIDTH-1:0] tod;
    logic [COID_WIDTH-1:0] next_coid;
    int next_set;
    lane_t placed[logic [COID_WIDTH-1:0]];

    function new(erd_exposure_model shared_model);
      model = shared_model;
      tod = TOD_START;
      next_coid = 64'h100;
      next_set = 0;
    endfunction

    // Fresh ids go round the open-order sets so directed orders never fill one by accident.
    function logic [COID_WIDTH-1:0] fresh_coid(input int session);
      while (open_set_of(session, next_coid) != next_set) next_coid++;
      next_set = (next_set + 1) % OPEN_SETS;
      return next_coid++;
    endfunction

    function void push(input step_kind_e kind, input lane_t record, input reason_e static_reason,
                       input bit session_rate, input bit hand_given, input reason_e hand_reason,
                       input string label, input bit same_window);
      step_t step;
      if (!same_window) tod += TOD_PER_WINDOW;
      step.kind = kind;
      step.same_window = same_window;
      step.record = record;
      if (record.tod == '0) step.record.tod = tod;
      step.static_reason = static_reason;
      step.session_rate = session_rate;
      step.hand_given = hand_given;
      step.hand_reason = hand_reason;
      step.write_row = '0;
      step.label = label;
      steps.push_back(step);
    endfunction

    function lane_t order_record(input order_type_e order_type, input bit sell, input int session,
                                 input int account, input int instrument,
                                 input logic [COID_WIDTH-1:0] coid, input longint quantity,
                                 input longint price, input int phase);
      lane_t record = LANE_IDLE;
      record.kind = EVENT_ORDER;
      record.event_type = order_type;
      record.side = sell ? SIDE_SELL : SIDE_BUY;
      record.session = SESSION_FIELD_WIDTH'(session);
      record.account = ACCOUNT_FIELD_WIDTH'(account);
      record.instrument = INSTRUMENT_FIELD_WIDTH'(instrument);
      record.client_order_id = coid;
      record.quantity = QUANTITY_WIDTH'(quantity);
      record.price = PRICE_WIDTH'(price);
      record.arrival_phase = PHASE_WIDTH'(phase);
      return record;
    endfunction

    function logic [COID_WIDTH-1:0] buy(input int account, input int instrument,
                                        input longint quantity, input longint price,
                                        input reason_e expected, input string label,
                                        input bit same_window = 0, input int phase = 0);
      return place(1'b0, account, instrument, quantity, price, expected, label, same_window, phase);
    endfunction

    function logic [COID_WIDTH-1:0] sell(input int account, input int instrument,
                                         input longint quantity, input longint price,
                                         input reason_e expected, input string label,
                                         input bit same_window = 0, input int phase = 0);
      return place(1'b1, account, instrument, quantity, price, expected, label, same_window, phase);
    endfunction

    function logic [COID_WIDTH-1:0] place(
        input bit is_sell, input int account, input int instrument, input longint quantity,
        input longint price, input reason_e expected, input string label, input bit same_window,
        input int phase);
      logic [COID_WIDTH-1:0] coid = fresh_coid(SESSION_DIRECTED);
      lane_t record = order_record(
          ORDER_NEW, is_sell, SESSION_DIRECTED, account, instrument, coid, quantity, price, phase
      );
      placed[coid] = record;
      push(STEP_ORDER, record, REASON_NONE, 0, 1, expected, label, same_window);
      return coid;
    endfunction

    function void new_with_coid(input bit is_sell, input int session, input int account,
                                input int instrument, input logic [COID_WIDTH-1:0] coid,
                                input longint quantity, input longint price,
                                input reason_e expected, input string label);
      lane_t record = order_record(
          ORDER_NEW, is_sell, session, account, instrument, coid, quantity, price, 0
      );
      if (expected == REASON_NONE) placed[coid] = record;
      push(STEP_ORDER, record, REASON_NONE, 0, 1, expected, label, 0);
    endfunction

    function void cancel(input logic [COID_WIDTH-1:0] coid, input reason_e expected,
                         input string label, input bit same_window = 0, input int phase = 0);
      lane_t named = placed[coid];
      lane_t record = order_record(
          ORDER_CANCEL,
          named.side == SIDE_SELL,
          int'(named.session),
          int'(named.account),
          int'(named.instrument),
          coid,
          0,
          0,
          phase
      );
      push(STEP_ORDER, record, REASON_NONE, 0, 1, expected, label, same_window);
    endfunction

    function void cancel_elsewhere(input logic [COID_WIDTH-1:0] coid, input int instrument,
                                   input reason_e expected, input string label);
      lane_t named = placed[coid];
      lane_t record = order_record(
          ORDER_CANCEL,
          named.side == SIDE_SELL,
          int'(named.session),
          int'(named.account),
          instrument,
          coid,
          0,
          0,
          0
      );
      push(STEP_ORDER, record, REASON_NONE, 0, 1, expected, label, 0);
    endfunction

    function void replace(input logic [COID_WIDTH-1:0] coid, input longint quantity,
                          input longint price, input reason_e expected, input string label,
                          input bit same_window = 0, input int phase = 0);
      lane_t named = placed[coid];
      lane_t record = order_record(
          ORDER_REPLACE,
          named.side == SIDE_SELL,
          int'(named.session),
          int'(named.account),
          int'(named.instrument),
          coid,
          quantity,
          price,
          phase
      );
      push(STEP_ORDER, record, REASON_NONE, 0, 1, expected, label, same_window);
    endfunction

    function void order_timed(input lane_t record, input reason_e static_reason,
                              input bit session_rate, input reason_e expected, input string label);
      push(STEP_ORDER, record, static_reason, session_rate, 1, expected, label, 0);
    endfunction

    function void report(input report_type_e report_type, input order_type_e request,
                         input logic [COID_WIDTH-1:0] coid, input longint quantity,
                         input longint price, input string label, input bit same_window = 0,
                         input int phase = 0);
      lane_t named = placed[coid];
      named.client_order_id = coid;
      report_on(named, report_type, request, quantity, price, label, same_window, phase);
    endfunction

    // A report carrying the keys of named.
    function void report_on(input lane_t named, input report_type_e report_type,
                            input order_type_e request, input longint quantity, input longint price,
                            input string label, input bit same_window = 0, input int phase = 0);
      lane_t record = LANE_IDLE;
      record.kind = EVENT_REPORT;
      record.event_type = report_type;
      record.request = request;
      record.session = named.session;
      record.account = named.account;
      record.instrument = named.instrument;
      record.client_order_id = named.client_order_id;
      record.quantity = QUANTITY_WIDTH'(quantity);
      record.price = PRICE_WIDTH'(price);
      record.arrival_phase = PHASE_WIDTH'(phase);
      push(STEP_REPORT, record, REASON_NONE, 0, 0, REASON_NONE, label, same_window);
    endfunction

    function void fill(input logic [COID_WIDTH-1:0] coid, input longint quantity,
                       input longint price, input string label, input bit same_window = 0,
                       input int phase = 0);
      report(REPORT_PARTIAL_FILL, ORDER_NEW, coid, quantity, price, label, same_window, phase);
    endfunction

    function void drop(input logic [COID_WIDTH-1:0] coid, input string label,
                       input bit same_window = 0, input int phase = 0);
      report(REPORT_UNSOLICITED, ORDER_NEW, coid, 0, 0, label, same_window, phase);
    endfunction

    // Long limit 100 at, one below and one above, and back-to-back orders with the middle one
    // rejected.
    function void long_limit();
      logic [COID_WIDTH-1:0] at, below, top, first, last, opposite;
      void'(buy(
          ACCOUNT_POSITION, INSTRUMENT_PLAIN, 101, 5, REASON_LONG_LIMIT, "long 101 over 100"
      ));
      at = buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 100, 5, REASON_NONE, "long 100 at 100");
      void'(buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 1, 5, REASON_LONG_LIMIT, "long 101 after 100"));
      drop(at, "release long 100");
      below = buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 99, 5, REASON_NONE, "long 99 below 100");
      top   = buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 1, 5, REASON_NONE, "long 99 + 1 at 100");
      void'(buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 1, 5, REASON_LONG_LIMIT, "long 101 by three"));
      drop(below, "release 99");
      drop(top, "release 1");
      first = buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 60, 5, REASON_NONE, "back to back first");
      void'(buy(
          ACCOUNT_POSITION, INSTRUMENT_PLAIN, 60, 5, REASON_LONG_LIMIT, "back to back middle"
      ));
      last = buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 40, 5, REASON_NONE, "back to back last");
      opposite = sell(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 30, 5, REASON_NONE, "sell beside long");
      drop(first, "release 60");
      drop(last, "release 40");
      drop(opposite, "release sell 30");
    endfunction

    // Short limit 50, alone and against a net long.
    function void short_limit();
      logic [COID_WIDTH-1:0] at, below, top, bought, against, flatten;
      void'(sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 51, 3, REASON_SHORT_LIMIT, "short 51 over 50"));
      at = sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 50, 3, REASON_NONE, "short 50 at 50");
      void'(sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 1, 3, REASON_SHORT_LIMIT, "short 51 after 50"));
      drop(at, "release short 50");
      below = sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 49, 3, REASON_NONE, "short 49 below 50");
      top   = sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 1, 3, REASON_NONE, "short 49 + 1 at 50");
      void'(sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 1, 3, REASON_SHORT_LIMIT, "short 51 by three"));
      drop(below, "release 49");
      drop(top, "release 1");
      bought = buy(ACCOUNT_POSITION, INSTRUMENT_TEN, 100, 3, REASON_NONE, "buy 100 to fill");
      fill(bought, 100, 3, "net 100");
      void'(buy(ACCOUNT_POSITION, INSTRUMENT_TEN, 1, 3, REASON_LONG_LIMIT, "net 100 + 1"));
      against = sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 150, 3, REASON_NONE, "sell 150 on net 100");
      void'(sell(
          ACCOUNT_POSITION, INSTRUMENT_TEN, 1, 3, REASON_SHORT_LIMIT, "sell 151 on net 100"
      ));
      drop(against, "release sell 150");
      flatten = sell(ACCOUNT_POSITION, INSTRUMENT_TEN, 100, 3, REASON_NONE, "sell 100 to flatten");
      fill(flatten, 100, 3, "net 0");
    endfunction

    // Short-sell restriction: short sale, long sale, and a sale made short by an earlier sell.
    function void short_sell();
      logic [COID_WIDTH-1:0] bought, long_sale, rest;
      void'(sell(
          ACCOUNT_POSITION,
          INSTRUMENT_SSR,
          1,
          2,
          REASON_SHORT_SELL_RESTRICTED,
          "short sale from flat"
      ));
      void'(sell(
          ACCOUNT_POSITION,
          INSTRUMENT_SSR,
          60,
          2,
          REASON_SHORT_SELL_RESTRICTED,
          "restriction before short limit"
      ));
      bought = buy(ACCOUNT_POSITION, INSTRUMENT_SSR, 100, 2, REASON_NONE, "buy 100 restricted");
      fill(bought, 100, 2, "net 100 restricted");
      long_sale = sell(ACCOUNT_POSITION, INSTRUMENT_SSR, 100, 2, REASON_NONE, "long sale 100");
      void'(sell(
          ACCOUNT_POSITION,
          INSTRUMENT_SSR,
          1,
          2,
          REASON_SHORT_SELL_RESTRICTED,
          "sale made short by earlier sell"
      ));
      replace(long_sale, 101, 2, REASON_SHORT_SELL_RESTRICTED, "replace sale up to 101");
      replace(long_sale, 90, 2, REASON_NONE, "replace sale down to 90");
      report(REPORT_ACK, ORDER_REPLACE, long_sale, 90, 2, "replace ack 90");
      rest = sell(ACCOUNT_POSITION, INSTRUMENT_SSR, 10, 2, REASON_NONE, "sale of the last 10");
      void'(sell(
          ACCOUNT_POSITION,
          INSTRUMENT_SSR,
          1,
          2,
          REASON_SHORT_SELL_RESTRICTED,
          "one more restricted"
      ));
      void'(buy(
          ACCOUNT_POSITION, INSTRUMENT_SSR, 1, 2, REASON_LONG_LIMIT, "buy side not restricted"
      ));
      fill(long_sale, 90, 2, "sold 90");
      fill(rest, 10, 2, "sold 10");
    endfunction

    // Credit limit 1000 with open and executed notional.
    function void credit_limit();
      logic [COID_WIDTH-1:0] at, below, nine, top, last;
      at = buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 10, 10, REASON_NONE, "credit 1000 at 1000");
      void'(buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 1, 1, REASON_CREDIT_LIMIT, "credit 1010"));
      drop(at, "release credit 1000");
      void'(buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 11, 10, REASON_CREDIT_LIMIT, "credit 1100"));
      below = buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 9, 11, REASON_NONE, "credit 990 below");
      nine  = buy(ACCOUNT_CREDIT, INSTRUMENT_PLAIN, 9, 1, REASON_NONE, "credit 999 one below");
      drop(nine, "release 9");
      top = buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 1, 1, REASON_NONE, "credit 990 + 10 at 1000");
      void'(buy(
          ACCOUNT_CREDIT, INSTRUMENT_PLAIN, 1, 1, REASON_CREDIT_LIMIT, "credit 1001 one above"
      ));
      void'(buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 1, 1, REASON_CREDIT_LIMIT, "credit 1010 by three"));
      void'(sell(ACCOUNT_CREDIT, INSTRUMENT_TEN, 1, -1, REASON_CREDIT_LIMIT, "negative price"));
      new_with_coid(0, SESSION_DIRECTED, ACCOUNT_CREDIT, INSTRUMENT_TEN, below, 1, 1,
                    REASON_DUPLICATE, "duplicate id");
      fill(below, 4, 12, "fill 4 at 12");
      drop(top, "release 10");
      cancel_elsewhere(below, INSTRUMENT_PLAIN, REASON_UNKNOWN_ORDER,
                       "cancel naming other instrument");
      cancel(below, REASON_NONE, "cancel 5 left");
      cancel(below, REASON_CANCEL_PENDING, "second cancel");
      replace(below, 9, 11, REASON_CANCEL_PENDING, "replace while cancel pending");
      report(REPORT_CANCEL_ACK, ORDER_CANCEL, below, 0, 0, "cancel ack");
      last = buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 52, 1, REASON_NONE, "credit 480 + 520 at 1000");
      void'(buy(ACCOUNT_CREDIT, INSTRUMENT_TEN, 1, 1, REASON_CREDIT_LIMIT, "credit 1010 executed"));
      drop(last, "release 520");
    endfunction

    // Credit used reaches 2^96 - 1 exactly: (2^24 - 1)(2^72 + 2^48 + 2^24 + 1) = 2^96 - 1.
    function void credit_overflow();
      logic [COID_WIDTH-1:0] placed_ids[$];
      for (int index = 0; index < 4; index++) begin
        placed_ids.push_back(buy(
                             ACCOUNT_OVERFLOW,
                             INSTRUMENT_WIDE,
                             64'd1 << 31,
                             longint'(PRICE_MOST_NEGATIVE),
                             REASON_NONE,
                             "wide 2^70 x M"
                             ));
      end
      placed_ids.push_back(
          buy(
          ACCOUNT_OVERFLOW, INSTRUMENT_WIDE, 64'd1 << 24, 64'd1 << 24, REASON_NONE, "wide 2^48 x M"
          ));
      placed_ids.push_back(
          buy(ACCOUNT_OVERFLOW, INSTRUMENT_WIDE, 64'd1 << 24, 1, REASON_NONE, "wide 2^24 x M"));
      void'(buy(
          ACCOUNT_OVERFLOW,
          INSTRUMENT_PLAIN,
          (64'd1 << 24) + 1,
          1,
          REASON_CREDIT_OVERFLOW,
          "credit 2^96 + 1"
      ));
      void'(buy(
          ACCOUNT_OVERFLOW,
          INSTRUMENT_PLAIN,
          64'd1 << 24,
          1,
          REASON_CREDIT_OVERFLOW,
          "credit 2^96 exactly"
      ));
      placed_ids.push_back(
          buy(
          ACCOUNT_OVERFLOW, INSTRUMENT_PLAIN, (64'd1 << 24) - 1, 1, REASON_NONE, "credit 2^96 - 1"
          ));
      void'(buy(
          ACCOUNT_OVERFLOW,
          INSTRUMENT_PLAIN,
          1,
          1,
          REASON_CREDIT_OVERFLOW,
          "credit 2^96 after ceiling"
      ));
      replace(placed_ids[0], 1, 1, REASON_NONE, "replace down at the ceiling");
      foreach (placed_ids[index]) drop(placed_ids[index], "release wide");
    endfunction

    // Executed notional saturates at 2^96 - 1. A pending replace keeps the entry through fills.
    function void executed_saturation();
      logic [COID_WIDTH-1:0] held;
      held = buy(ACCOUNT_SATURATION, INSTRUMENT_WIDE, 1, 1, REASON_NONE, "held order");
      replace(held, 2, 1, REASON_NONE, "replace keeps the entry");
      for (int index = 0; index < 4; index++) begin
        fill(held, 64'd1 << 31, longint'(PRICE_MOST_NEGATIVE), "overfill 2^70 x M");
      end
      fill(held, 64'd1 << 24, 64'd1 << 24, "fill 2^48 x M");
      fill(held, 64'd1 << 24, 1, "fill 2^24 x M");
      fill(held, 2, 1, "fill past 2^96");
      fill(held, 1, 1, "fill at saturation");
      void'(buy(
          ACCOUNT_SATURATION,
          INSTRUMENT_PLAIN,
          1,
          1,
          REASON_CREDIT_OVERFLOW,
          "order on saturated credit"
      ));
      cancel(held, REASON_NONE, "cancel under pending replace");
      report(REPORT_CANCEL_ACK, ORDER_CANCEL, held, 0, 0, "cancel ack releases 2M");
      void'(buy(
          ACCOUNT_SATURATION,
          INSTRUMENT_PLAIN,
          1,
          1,
          REASON_CREDIT_OVERFLOW,
          "executed alone at 2^96 - 1"
      ));
    endfunction

    // Five positions in one set. The set is the highest one empty in the model, away from the
    // low sets that the later scenarios use.
    function void position_set_full();
      int chosen_set = -1;
      int members[$];
      logic [COID_WIDTH-1:0] ids[5];
      logic [COID_WIDTH-1:0] extra;
      for (int set = POSITION_SETS - 1; set >= 0 && chosen_set < 0; set--) begin
        bit empty = 1'b1;
        for (int way = 0; way < WAYS; way++) if (model.positions[set][way].valid) empty = 1'b0;
        if (empty) chosen_set = set;
      end
      for (int instrument = INSTRUMENT_SPARE_FIRST; instrument < INSTRUMENTS; instrument++) begin
        if (position_set_of(ACCOUNT_SET_FULL, instrument) == chosen_set && members.size() < 5)
          members.push_back(instrument);
      end
      if (members.size() < 5) begin
        $error("scenarios: no five instruments share a position set");
        return;
      end
      for (int index = 0; index < 4; index++) begin
        ids[index] =
            buy(ACCOUNT_SET_FULL, members[index], 1, 1, REASON_NONE, "fill a position set");
      end
      void'(buy(ACCOUNT_SET_FULL, members[4], 1, 1, REASON_POSITION_SET_FULL, "fifth position"));
      extra =
          sell(ACCOUNT_SET_FULL, members[1], 1, 1, REASON_NONE, "existing position in full set");
      drop(ids[0], "free way 0");
      ids[4] = buy(ACCOUNT_SET_FULL, members[4], 1, 1, REASON_NONE, "fifth takes way 0");
      fill(ids[2], 1, 1, "net 1 keeps its way");
      void'(buy(ACCOUNT_SET_FULL, members[0], 1, 1, REASON_POSITION_SET_FULL, "full again"));
    endfunction

    // Five new orders in one open-order set, and a duplicate ahead of the full set.
    function void order_set_full();
      int chosen_set = -1;
      logic [COID_WIDTH-1:0] ids[$];
      logic [COID_WIDTH-1:0] coid = 64'h5000;
      for (int set = 0; set < OPEN_SETS && chosen_set < 0; set++) begin
        bit empty = 1'b1;
        for (int way = 0; way < WAYS; way++) if (model.orders[set][way].valid) empty = 1'b0;
        if (empty) chosen_set = set;
      end
      while (ids.size() < 5) begin
        if (open_set_of(SESSION_SET_FULL, coid) == chosen_set) ids.push_back(coid);
        coid++;
      end
      for (int index = 0; index < 4; index++) begin
        new_with_coid(0, SESSION_SET_FULL, ACCOUNT_SET_FULL, INSTRUMENT_PLAIN, ids[index], 1, 1,
                      REASON_NONE, "fill an order set");
      end
      new_with_coid(0, SESSION_SET_FULL, ACCOUNT_SET_FULL, INSTRUMENT_PLAIN, ids[4], 1, 1,
                    REASON_ORDER_SET_FULL, "fifth order");
      new_with_coid(0, SESSION_SET_FULL, ACCOUNT_SET_FULL, INSTRUMENT_PLAIN, ids[1], 1, 1,
                    REASON_DUPLICATE, "duplicate in a full set");
      for (int index = 0; index < 4; index++) drop(ids[index], "empty the order set");
    endfunction

    // Replace deltas: positive, zero while over the credit limit, and each check alone.
    function void replace_deltas();
      logic [COID_WIDTH-1:0] held;
      held = buy(ACCOUNT_REPLACE, INSTRUMENT_TEN, 10, 5, REASON_NONE, "replace base 10 at 5");
      replace(held, 15, 5, REASON_NONE, "positive delta at both limits");
      replace(held, 15, 5, REASON_REPLACE_PENDING, "second replace");
      report(REPORT_ACK, ORDER_REPLACE, held, 15, 5, "replace ack 15");
      fill(held, 1, 10, "fill above the order price");
      replace(held, 10, 5, REASON_NONE, "zero delta over the credit limit");
      replace(held, 10, 5, REASON_REPLACE_PENDING, "replace behind a pending one");
      report(REPORT_REJECT, ORDER_REPLACE, held, 14, 5, "replace reject 14 live");
      replace(held, 14, 6, REASON_CREDIT_LIMIT, "notional delta only");
      replace(held, 16, 2, REASON_LONG_LIMIT, "quantity delta over the long limit");
      replace(held, 15, 2, REASON_NONE, "quantity delta only, credit over the limit");
      report(REPORT_ACK, ORDER_REPLACE, held, 15, 2, "replace ack 15 at 2");
      drop(held, "release replaced");
    endfunction

    // Account bucket with burst 2 and one token per 1024 ns.
    function void token_bucket();
      logic [TOD_WIDTH-1:0] start = TOD_START;
      logic [COID_WIDTH-1:0] first;
      lane_t record;
      first = bucket_order(ORDER_NEW, ACCOUNT_BUCKET, start, '0, REASON_NONE, 0, REASON_NONE,
                           "bucket full from init");
      void'(bucket_order(
          ORDER_NEW, ACCOUNT_BUCKET, start, '0, REASON_NONE, 0, REASON_NONE, "second token same tod"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 1023,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "one ns short of a token"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 1024,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "token exactly refilled"
      ));
      void'(bucket_order(
          ORDER_CANCEL,
          ACCOUNT_BUCKET,
          start + 2048,
          first,
          REASON_NONE,
          0,
          REASON_NONE,
          "cancel refills only"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 2048,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "token left by cancel"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 2043,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "tod step backwards"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 2043 + 1024,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "refill after backward step"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 100_000,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "burst cap first"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 100_000,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "burst cap second"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 100_000,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "burst cap empty"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 100_000,
          '0,
          REASON_NONE,
          1,
          REASON_SESSION_RATE,
          "session rate before account rate"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 102_048,
          '0,
          REASON_KILL_ACCOUNT,
          0,
          REASON_KILL_ACCOUNT,
          "killed order refills"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 102_048,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "token after kill refill"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 200_000,
          '0,
          REASON_FRAMING,
          0,
          REASON_FRAMING,
          "framing error leaves bucket"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 102_048,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "last token of the burst"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 102_048,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "burst spent"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 104_000,
          '0,
          REASON_GATE_DISABLED,
          0,
          REASON_GATE_DISABLED,
          "gate disabled keeps bucket"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 102_900,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "refill from before disabled order"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 103_072,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "token after disabled order"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 50_000,
          '0,
          REASON_GATE_DISABLED,
          0,
          REASON_GATE_DISABLED,
          "disabled order after tod step back"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 60_000,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "step back across disabled order"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_BUCKET,
          start + 61_024,
          '0,
          REASON_NONE,
          0,
          REASON_NONE,
          "refill from the new bucket time"
      ));
      void'(bucket_order(
          ORDER_NEW,
          ACCOUNT_WRAP,
          ~64'd511,
          '0,
          REASON_NONE,
          0,
          REASON_ACCOUNT_RATE,
          "first order near 2^64"
      ));
      void'(bucket_order(
          ORDER_NEW, ACCOUNT_WRAP, 64'd511, '0, REASON_NONE, 0, REASON_ACCOUNT_RATE, "wrap 1023 ns"
      ));
      void'(bucket_order(
          ORDER_NEW, ACCOUNT_WRAP, 64'd512, '0, REASON_NONE, 0, REASON_NONE, "wrap 1024 ns"
      ));
    endfunction

    function logic [COID_WIDTH-1:0] bucket_order(
        input order_type_e order_type, input int account, input logic [TOD_WIDTH-1:0] at,
        input logic [COID_WIDTH-1:0] named, input reason_e static_reason, input bit session_rate,
        input reason_e expected, input string label);
      logic [COID_WIDTH-1:0] coid = order_type == ORDER_NEW ? fresh_coid(SESSION_DIRECTED) : named;
      lane_t record = order_record(
          order_type,
          0,
          SESSION_DIRECTED,
          account,
          INSTRUMENT_PLAIN,
          coid,
          order_type == ORDER_NEW ? 1 : 0,
          1,
          0
      );
      record.tod = at;
      mark_static(record, static_reason);
      if (order_type == ORDER_NEW && expected == REASON_NONE) placed[coid] = record;
      order_timed(record, static_reason, session_rate, expected, label);
      return coid;
    endfunction

    // Orders and reports that share a window, in both orders and on a tie.
    function void same_window();
      logic [COID_WIDTH-1:0] first, against, sale, bought, more, last, flatten;
      first = buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 100, 5, REASON_NONE, "window buy 100");
      fill(first, 100, 5, "window fill 100", 0, 0);
      against = sell(
          ACCOUNT_POSITION,
          INSTRUMENT_PLAIN,
          150,
          5,
          REASON_NONE,
          "sell 150 after fill in window",
          1,
          1
      );
      void'(buy(
          ACCOUNT_POSITION, INSTRUMENT_PLAIN, 1, 5, REASON_LONG_LIMIT, "order before drop", 0, 0
      ));
      drop(against, "drop after order", 1, 2);
      sale = sell(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 100, 5, REASON_NONE, "sell 100 on net 100");
      fill(sale, 40, 5, "tie fill first", 0, 1);
      bought =
          buy(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 40, 5, REASON_NONE, "tie buy sees fill", 1, 1);
      void'(buy(
          ACCOUNT_POSITION, INSTRUMENT_PLAIN, 1, 5, REASON_LONG_LIMIT, "order before fill", 0, 0
      ));
      fill(bought, 40, 5, "fill after order", 1, 3);
      more = sell(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 50, 5, REASON_NONE, "sell 50 more");
      fill(more, 20, 5, "fill then replace", 0, 0);
      replace(more, 40, 5, REASON_NONE, "replace after fill in window", 1, 3);
      replace(more, 40, 5, REASON_REPLACE_PENDING, "replace before ack", 0, 1);
      report(REPORT_ACK, ORDER_REPLACE, more, 40, 5, "ack after replace", 1, 2);
      fill(sale, 60, 5, "tie fill on sell side", 0, 0);
      last = sell(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 30, 5, REASON_NONE, "sell 30 at short limit",
                  1, 0);
      void'(sell(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 1, 5, REASON_SHORT_LIMIT, "sell 1 over"));
      drop(more, "release 40");
      drop(last, "release 30");
      flatten = sell(ACCOUNT_POSITION, INSTRUMENT_PLAIN, 20, 5, REASON_NONE, "sell 20 to flatten");
      fill(flatten, 20, 5, "flat");
    endfunction

    // Reports that match nothing, and reports on every effect.
    function void report_effects();
      logic [COID_WIDTH-1:0] held, other;
      lane_t record;
      held = buy(ACCOUNT_CREDIT, INSTRUMENT_PLAIN, 10, 7, REASON_NONE, "report target");
      report(REPORT_ACK, ORDER_NEW, held, 0, 0, "ack new");
      report(REPORT_ACK, ORDER_CANCEL, held, 0, 0, "ack cancel changes nothing");
      report(REPORT_PARTIAL_FILL, ORDER_NEW, held, 3, 7, "malformed fill ignored");
      steps[$].record.bad_field = 1'b1;
      record = placed[held];
      record.instrument = INSTRUMENT_FIELD_WIDTH'(INSTRUMENT_TEN);
      report_on(record, REPORT_PARTIAL_FILL, ORDER_NEW, 3, 7, "fill naming other instrument");
      record.instrument = INSTRUMENT_FIELD_WIDTH'(INSTRUMENT_PLAIN);
      record.client_order_id = 64'hBEEF;
      report_on(record, REPORT_FULL_FILL, ORDER_NEW, 3, 7, "fill of unknown id");
      report(REPORT_FULL_FILL, ORDER_NEW, held, 3, 9, "partial by full-fill type");
      report(REPORT_REJECT, ORDER_CANCEL, held, 0, 0, "cancel reject on open order");
      report(REPORT_REJECT, ORDER_NEW, held, 0, 0, "exchange reject closes");
      other = sell(ACCOUNT_CREDIT, INSTRUMENT_PLAIN, 10, 7, REASON_NONE, "second target");
      replace(other, 12, 7, REASON_NONE, "replace up 12");
      fill(other, 11, 7, "fill under pending replace");
      report(REPORT_REJECT, ORDER_REPLACE, other, 0, 7, "replace reject carrying 0 closes");
      other = sell(ACCOUNT_CREDIT, INSTRUMENT_PLAIN, 10, 7, REASON_NONE, "third target");
      replace(other, 5, 7, REASON_NONE, "replace down 5");
      report(REPORT_ACK, ORDER_REPLACE, other, 0, 7, "replace ack carrying 0 closes");
      other = buy(ACCOUNT_CREDIT, INSTRUMENT_PLAIN, 10, 7, REASON_NONE, "fourth target");
      fill(other, 12, 7, "overfill closes");
    endfunction

    // Two events of one account on two positions in one window, in both orders and on a tie.
    function void same_account();
      logic [COID_WIDTH-1:0] first, second, third, fifth, last;
      first  = buy(ACCOUNT_LANES, INSTRUMENT_PLAIN, 50, 10, REASON_NONE, "lanes buy 50");
      second = buy(ACCOUNT_LANES, INSTRUMENT_TEN, 20, 10, REASON_NONE, "lanes buy 20 at ten");
      fill(first, 50, 12, "lanes fill above price", 0, 0);
      void'(buy(
          ACCOUNT_LANES,
          INSTRUMENT_PLAIN,
          741,
          10,
          REASON_CREDIT_LIMIT,
          "lanes order sees fill",
          1,
          2
      ));
      third =
          sell(ACCOUNT_LANES, INSTRUMENT_TEN, 5, 10, REASON_NONE, "lanes order before drop", 0, 0);
      drop(second, "lanes drop after order", 1, 1);
      last = buy(ACCOUNT_LANES, INSTRUMENT_PLAIN, 890, 10, REASON_NONE, "lanes credit at limit");
      fill(third, 5, 10, "lanes tie fill", 0, 2);
      void'(buy(
          ACCOUNT_LANES, INSTRUMENT_PLAIN, 1, 1, REASON_CREDIT_LIMIT, "lanes tie order", 1, 2
      ));
      drop(last, "lanes release");
      fifth = buy(ACCOUNT_LANES, INSTRUMENT_PLAIN, 10, 10, REASON_NONE, "lanes buy 10");
      fill(fifth, 4, 10, "lanes fill before cancel", 0, 1);
      cancel(fifth, REASON_NONE, "lanes cancel after fill", 1, 2);
      report(REPORT_CANCEL_ACK, ORDER_CANCEL, fifth, 0, 0, "lanes cancel ack");
      last =
          buy(ACCOUNT_LANES, INSTRUMENT_PLAIN, 8860, 1, REASON_NONE, "lanes credit after cancel");
      drop(last, "lanes release again");
    endfunction

    // Register writes of an account state row and a position, then orders on them. A written
    // row needs the write data for four rounds, so the next access waits three windows.
    function void state_writes();
      account_state_t state = '0;
      position_entry_t position = '0;
      int set = position_set_of(ACCOUNT_WRITTEN, INSTRUMENT_PLAIN);
      int way = WAYS - 1;
      logic [COID_WIDTH-1:0] held;
      for (int candidate = 0; candidate < WAYS; candidate++)
      if (!model.positions[set][candidate].valid) way = candidate;
      state.executed_notional = NOTIONAL_WIDTH'(ALL_96 - 10);
      state.bucket_level = 3 * TOKEN;
      state.bucket_time = tod;
      access (TABLE_ACCOUNT_STATE, ACCOUNT_WRITTEN, 0, 1'b1, (TABLE_DATA_WORDS * 32)'(state),
              "write account state");
      idle(3);
      position.valid = 1'b1;
      position.account = ACCOUNT_FIELD_WIDTH'(ACCOUNT_WRITTEN);
      position.instrument = INSTRUMENT_FIELD_WIDTH'(INSTRUMENT_PLAIN);
      position.net = 48'sd90;
      access (TABLE_POSITION, set, way, 1'b1, (TABLE_DATA_WORDS * 32)'(position), "write position");
      idle(3);
      access (TABLE_ACCOUNT_STATE, ACCOUNT_WRITTEN, 0, 1'b0, '0, "read written account");
      access (TABLE_POSITION, set, way, 1'b0, '0, "read written position");
      held = buy(ACCOUNT_WRITTEN, INSTRUMENT_PLAIN, 10, 1, REASON_NONE, "written order at ceiling");
      void'(buy(ACCOUNT_WRITTEN, INSTRUMENT_PLAIN, 1, 1, REASON_LONG_LIMIT, "written long limit"));
      void'(sell(
          ACCOUNT_WRITTEN, INSTRUMENT_PLAIN, 1, 1, REASON_CREDIT_OVERFLOW, "written credit overflow"
      ));
      replace(held, 5, 1, REASON_NONE, "written replace down");
      replace(held, 5, 1, REASON_REPLACE_PENDING, "written second replace");
    endfunction

    function void access (input table_e table_id, input int row, input int way, input bit write,
                          input logic [TABLE_DATA_WORDS*32-1:0] image, input string label);
      lane_t record = LANE_IDLE;
      record.kind = EVENT_ACCESS;
      record.access.table_id = table_id;
      record.access.row = 24'(row);
      record.access.way = WAY_WIDTH'(way);
      record.access.write = write;
      record.arrival_phase = PHASE_WIDTH'(PHASES - 1);
      push(STEP_ACCESS, record, REASON_NONE, 0, 0, REASON_NONE, label, 0);
      steps[$].write_row = image;
    endfunction

    function void idle(input int windows);
      repeat (windows) push(STEP_IDLE, LANE_IDLE, REASON_NONE, 0, 0, REASON_NONE, "idle", 0);
    endfunction

    // Reads every position way and every account state row.
    function void sweep();
      steps.delete();
      for (int set = 0; set < POSITION_SETS; set++)
      for (int way = 0; way < WAYS; way++) access (TABLE_POSITION, set, way, 1'b0, '0, "sweep");
      for (int account = 0; account < ACCOUNTS; account++)
      access (TABLE_ACCOUNT_STATE, account, 0, 1'b0, '0, "sweep");
    endfunction

    // Scenarios are built one at a time, each on the state the previous one left.
    function void build(input int index);
      steps.delete();
      case (index)
        0: long_limit();
        1: short_limit();
        2: short_sell();
        3: credit_limit();
        4: credit_overflow();
        5: executed_saturation();
        6: position_set_full();
        7: order_set_full();
        8: replace_deltas();
        9: token_bucket();
        10: same_window();
        11: report_effects();
        12: state_writes();
        default: same_account();
      endcase
    endfunction
  endclass

  // HAND-WORKED FIGURES
  // State and audit figures after chosen directed steps, worked from the rules by hand. Returns
  // one message per mismatch.

  function automatic void expect_value(ref string failures[$], input string label,
                                       input string what, input wide_t seen, input wide_t expected);
    if (seen !== expected)
      failures.push_back($sformatf("%s: %s is 0x%0h, worked 0x%0h", label, what, seen, expected));
  endfunction

  function automatic void expect_position(
      ref string failures[$], input erd_exposure_model model, input string label, input int account,
      input int instrument, input longint net, input longint open_buy, input longint open_sell);
    position_entry_t position = model.position_of(account, instrument);
    expect_value(failures, label, "net", wide_t'(longint'(position.net)), wide_t'(net));
    expect_value(failures, label, "open buy", wide_t'(position.open_buy), wide_t'(open_buy));
    expect_value(failures, label, "open sell", wide_t'(position.open_sell), wide_t'(open_sell));
  endfunction

  function automatic void expect_account(ref string failures[$], input erd_exposure_model model,
                                         input string label, input int account,
                                         input wide_t open_notional, input wide_t executed);
    account_state_t state = model.read_account_state(account);
    expect_value(failures, label, "open notional", wide_t'(state.open_notional), open_notional);
    expect_value(failures, label, "executed notional", wide_t'(state.executed_notional), executed);
  endfunction

  function automatic void expect_bucket(
      ref string failures[$], input erd_exposure_model model, input string label, input int account,
      input logic [TOKEN_WIDTH-1:0] level, input logic [TOD_WIDTH-1:0] bucket_time);
    account_state_t state = model.read_account_state(account);
    expect_value(failures, label, "bucket level", wide_t'(state.bucket_level), wide_t'(level));
    expect_value(failures, label, "bucket time", wide_t'(state.bucket_time), wide_t'(bucket_time));
  endfunction

  function automatic void expect_figures(ref string failures[$], input string label,
                                         input audit_figures_t figures, input longint worst_before,
                                         input longint worst_after, input wide_t credit_before,
                                         input wide_t credit_after);
    expect_value(failures, label, "position before", wide_t'(longint'(figures.position_before)),
                 wide_t'(worst_before));
    expect_value(failures, label, "position after", wide_t'(longint'(figures.position_after)),
                 wide_t'(worst_after));
    expect_value(failures, label, "credit before", wide_t'(figures.credit_before), credit_before);
    expect_value(failures, label, "credit after", wide_t'(figures.credit_after), credit_after);
  endfunction

  function automatic void hand_check(ref string failures[$], input erd_exposure_model model,
                                     input step_t step, input order_result_t order_result,
                                     input report_result_t report_result);
    string label = step.label;
    int account = int'(step.record.account);
    int instrument = int'(step.record.instrument);
    if (step.kind == STEP_ORDER && step.hand_given && order_result.reason != step.hand_reason)
      failures.push_back(
          $sformatf("%s: reason 0x%02h, worked 0x%02h", label, order_result.reason, step.hand_reason
          ));
    case (label)
      "long 100 at 100": expect_figures(failures, label, order_result.figures, 0, 100, 0, 500);
      "back to back middle":
      expect_figures(failures, label, order_result.figures, 60, 60, 300, 300);
      "sell beside long": expect_figures(failures, label, order_result.figures, 0, 30, 500, 650);
      "sell 150 on net 100": begin
        expect_position(failures, model, label, account, instrument, 100, 0, 150);
        expect_figures(failures, label, order_result.figures, -100, 50, 3000, 7500);
      end
      "replace ack 90": expect_position(failures, model, label, account, instrument, 100, 0, 90);
      "fill 4 at 12": begin
        expect_account(failures, model, label, account, 560, 480);
        expect_figures(failures, label, report_result.figures, 10, 10, 1000, 1040);
      end
      "credit 999 one below": expect_figures(failures, label, order_result.figures, 0, 9, 990, 999);
      "cancel ack": expect_account(failures, model, label, account, 0, 480);
      "release 520": expect_position(failures, model, label, account, instrument, 4, 0, 0);
      "credit 2^96 - 1": begin
        expect_account(failures, model, label, account, ALL_96, 0);
        expect_figures(failures, label, order_result.figures, 0, (64'd1 << 24) - 1,
                       ALL_96 - WIDE_MULTIPLIER, ALL_96);
      end
      "fill 2^24 x M":
      expect_account(failures, model, label, account, 2 * WIDE_MULTIPLIER,
                     ALL_96 - WIDE_MULTIPLIER);
      "fill past 2^96", "fill at saturation":
      expect_account(failures, model, label, account, 2 * WIDE_MULTIPLIER, ALL_96);
      "cancel ack releases 2M": begin
        expect_account(failures, model, label, account, 0, ALL_96);
        expect_position(failures, model, label, account, instrument,
                        longint'(64'd1 << 33) + longint'(64'd1 << 25) + 3, 0, 0);
      end
      "fifth takes way 0": begin
        if (model.find_position(account, instrument) != 0)
          failures.push_back(
              $sformatf("%s: way %0d, worked 0", label, model.find_position(account, instrument)));
      end
      "net 1 keeps its way": begin
        if (model.find_position(account, instrument) != 2)
          failures.push_back(
              $sformatf("%s: way %0d, worked 2", label, model.find_position(account, instrument)));
        expect_position(failures, model, label, account, instrument, 1, 0, 0);
      end
      "fill above the order price": begin
        expect_account(failures, model, label, account, 700, 100);
        expect_figures(failures, label, report_result.figures, 15, 15, 750, 800);
      end
      "quantity delta only, credit over the limit":
      expect_figures(failures, label, order_result.figures, 15, 16, 800, 800);
      "replace ack 15 at 2": begin
        expect_account(failures, model, label, account, 300, 100);
        expect_position(failures, model, label, account, instrument, 1, 15, 0);
      end
      "one ns short of a token":
      expect_bucket(failures, model, label, account, TOKEN_SHORT, TOD_START + 1023);
      "token exactly refilled": expect_bucket(failures, model, label, account, 0, TOD_START + 1024);
      "cancel refills only":
      expect_bucket(failures, model, label, account, TOKEN, TOD_START + 2048);
      "tod step backwards": expect_bucket(failures, model, label, account, 0, TOD_START + 2043);
      "burst cap first": expect_bucket(failures, model, label, account, TOKEN, TOD_START + 100_000);
      "killed order refills":
      expect_bucket(failures, model, label, account, 2 * TOKEN, TOD_START + 102_048);
      "framing error leaves bucket":
      expect_bucket(failures, model, label, account, TOKEN, TOD_START + 102_048);
      "wrap 1023 ns": expect_bucket(failures, model, label, account, TOKEN_SHORT, 64'd511);
      "wrap 1024 ns": expect_bucket(failures, model, label, account, 0, 64'd512);
      "replace after fill in window":
      expect_position(failures, model, label, account, instrument, 80, 0, 100);
      "sell 30 at short limit": begin
        expect_position(failures, model, label, account, instrument, 20, 0, 70);
        expect_figures(failures, label, order_result.figures, 20, 50, 7900, 8050);
      end
      "flat": begin
        if (model.find_position(account, instrument) >= 0)
          failures.push_back($sformatf("%s: position entry still valid", label));
      end
      "partial by full-fill type": expect_account(failures, model, label, account, 49, 507);
      "exchange reject closes": expect_account(failures, model, label, account, 0, 507);
      "fill under pending replace": begin
        if (!report_result.overfill) failures.push_back($sformatf("%s: no overfill", label));
        expect_account(failures, model, label, account, 84, 584);
        expect_position(failures, model, label, account, instrument, -8, 0, 12);
      end
      "fill of unknown id", "fill naming other instrument", "malformed fill ignored": begin
        if (report_result.hit) failures.push_back($sformatf("%s: report hit", label));
        expect_account(failures, model, label, account, 70, 480);
      end
      "overfill closes": begin
        expect_account(failures, model, label, account, 0, 668);
        expect_position(failures, model, label, account, instrument, 4, 0, 0);
      end
      "written order at ceiling": begin
        expect_account(failures, model, label, account, 10, ALL_96 - 10);
        expect_position(failures, model, label, account, instrument, 90, 10, 0);
        expect_value(failures, label, "bucket level", wide_t'(model.read_account_state(account
                     ).bucket_level), wide_t'(2 * TOKEN));
      end
      "lanes order sees fill": expect_account(failures, model, label, account, 2000, 600);
      "lanes drop after order": expect_account(failures, model, label, account, 500, 600);
      "lanes credit at limit":
      expect_figures(failures, label, order_result.figures, 50, 940, 1100, 10_000);
      "lanes cancel after fill": begin
        expect_account(failures, model, label, account, 60, 1140);
        expect_position(failures, model, label, account, instrument, 54, 6, 0);
        expect_figures(failures, label, order_result.figures, 60, 60, 1200, 1200);
      end
      "lanes credit after cancel":
      expect_figures(failures, label, order_result.figures, 54, 8914, 1140, 10_000);
      "lanes tie order": begin
        expect_account(failures, model, label, account, 8900, 1100);
        expect_position(failures, model, label, account, INSTRUMENT_TEN, -5, 0, 0);
      end
      "written second replace":
      expect_value(failures, label, "bucket level", wide_t'(model.read_account_state(account
                   ).bucket_level), wide_t'(TOKEN));
      default: ;
    endcase
  endfunction

  // Sets the lane bits that go with a static reason. The other static reasons are decided
  // outside the exposure unit and reach it only as a reject.
  function automatic void mark_static(ref lane_t record, input reason_e static_reason);
    case (static_reason)
      REASON_FRAMING: record.framing_error = 1'b1;
      REASON_BAD_FIELD: record.bad_field = 1'b1;
      REASON_GATE_DISABLED: record.disabled = 1'b1;
      REASON_KILL_GLOBAL: record.killed = KILL_GLOBAL;
      REASON_KILL_SESSION: record.killed = KILL_SESSION;
      REASON_KILL_ACCOUNT: record.killed = KILL_ACCOUNT;
      REASON_BAD_QUANTITY: record.quantity = '0;
      default: ;
    endcase
  endfunction

  // RANDOM STIMULUS
  // One window at a time from the model state before it. Keys are drawn from small pools, so
  // events meet on orders, positions and accounts.
  class erd_exposure_random;
    erd_exposure_model model;
    logic [COID_WIDTH-1:0] next_coid;
    logic [TOD_WIDTH-1:0] tod;
    longint requested_price[logic [COID_WIDTH-1:0]];
    int windows = 0;

    function new(erd_exposure_model shared_model, input logic [TOD_WIDTH-1:0] start);
      model = shared_model;
      next_coid = 64'h10_0000;
      tod = start;
    endfunction

    function bit chance(input int percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    function int random_account();
      return ACCOUNT_RANDOM_FIRST + int'($urandom_range(0, ACCOUNT_RANDOM_COUNT - 1));
    endfunction

    function int random_instrument();
      return INSTRUMENT_RANDOM[$urandom_range(0, INSTRUMENT_RANDOM_COUNT-1)];
    endfunction

    function longint random_price();
      longint price = longint'($urandom_range(1, 400));
      if (chance(3)) price = longint'($urandom_range(1, 100_000));
      return chance(10) ? -price : price;
    endfunction

    function longint random_quantity();
      if (chance(5)) return longint'($urandom_range(500, 3000));
      return longint'($urandom_range(1, 150));
    endfunction

    function reason_e random_static(ref lane_t record);
      reason_e reason;
      int draw = $urandom_range(0, 11);
      case (draw)
        0: reason = REASON_FRAMING;
        1: reason = REASON_BAD_FIELD;
        2: reason = REASON_GATE_DISABLED;
        3: reason = REASON_UNKNOWN_SESSION;
        4: begin
          reason = REASON_UNKNOWN_ACCOUNT;
          if (chance(50)) record.account = ACCOUNT_FIELD_WIDTH'(ACCOUNTS + $urandom_range(0, 99));
          else record.account = ACCOUNT_FIELD_WIDTH'(ACCOUNT_INVALID);
        end
        5: begin
          reason = REASON_UNKNOWN_INSTRUMENT;
          if (chance(50))
            record.instrument = INSTRUMENT_FIELD_WIDTH'(INSTRUMENTS + $urandom_range(0, 99));
        end
        6: reason = REASON_KILL_GLOBAL;
        7: reason = REASON_KILL_SESSION;
        8: reason = REASON_KILL_ACCOUNT;
        9: reason = REASON_MAX_QUANTITY;
        10: reason = REASON_TICK;
        default: reason = REASON_COLLAR;
      endcase
      if (record.event_type == ORDER_CANCEL && reason >= REASON_BAD_QUANTITY)
        reason = REASON_KILL_GLOBAL;
      mark_static(record, reason);
      return reason;
    endfunction

    function lane_t random_order(ref reason_e static_reason, ref bit session_rate);
      lane_t record = LANE_IDLE;
      order_key_t keys[$];
      order_entry_t entry;
      int draw = $urandom_range(0, 99);
      model.live_keys(keys);
      record.kind = EVENT_ORDER;
      record.tod  = tod;
      if (keys.size() == 0 || draw < 55) begin
        record.event_type = ORDER_NEW;
        record.session = SESSION_FIELD_WIDTH'($urandom_range(0, RANDOM_SESSIONS - 1));
        record.client_order_id = next_coid++;
        record.account = ACCOUNT_FIELD_WIDTH'(random_account());
        record.instrument = INSTRUMENT_FIELD_WIDTH'(random_instrument());
        record.side = chance(50) ? SIDE_SELL : SIDE_BUY;
        record.quantity = QUANTITY_WIDTH'(random_quantity());
        record.price = PRICE_WIDTH'(random_price());
        if (keys.size() > 0 && chance(6)) begin
          order_key_t key = keys[$urandom_range(0, keys.size()-1)];
          record.session = SESSION_FIELD_WIDTH'(key.session);
          record.client_order_id = key.client_order_id;
        end
      end else begin
        order_key_t key = keys[$urandom_range(0, keys.size()-1)];
        entry = model.entry_of(key);
        if (entry.cancel_pending && chance(80)) begin
          key   = keys[$urandom_range(0, keys.size()-1)];
          entry = model.entry_of(key);
        end
        record.event_type = draw < 70 ? ORDER_CANCEL : ORDER_REPLACE;
        record.session = SESSION_FIELD_WIDTH'(key.session);
        record.client_order_id = key.client_order_id;
        record.account = entry.account;
        record.instrument = entry.instrument;
        record.side = entry.side ? SIDE_SELL : SIDE_BUY;
        if (chance(5)) record.account = ACCOUNT_FIELD_WIDTH'(random_account());
        if (chance(5)) record.instrument = INSTRUMENT_FIELD_WIDTH'(random_instrument());
        if (chance(3)) record.client_order_id = next_coid + 64'h1000;
        if (record.event_type == ORDER_REPLACE) begin
          longint leaves = longint'(entry.live.leaves);
          longint quantity = chance(
              50
          ) ? leaves + longint'($urandom_range(
              0, 40
          )) : leaves - longint'($urandom_range(
              0, 40
          ));
          record.quantity = QUANTITY_WIDTH'(quantity < 1 ? 1 : quantity);
          record.price = chance(50) ? entry.live.price : PRICE_WIDTH'(random_price());
          requested_price[record.client_order_id] = longint'(record.price);
        end
      end
      static_reason = REASON_NONE;
      if (chance(8)) static_reason = random_static(record);
      session_rate = chance(4);
      return record;
    endfunction

    function lane_t random_report();
      lane_t record = LANE_IDLE;
      order_key_t keys[$];
      order_entry_t entry;
      int draw = $urandom_range(0, 99);
      longint leaves;
      model.live_keys(keys);
      record.kind = EVENT_REPORT;
      record.tod  = tod;
      if (keys.size() == 0 || chance(6)) begin
        record.event_type = REPORT_PARTIAL_FILL;
        record.session = SESSION_FIELD_WIDTH'($urandom_range(0, RANDOM_SESSIONS - 1));
        record.client_order_id = next_coid + 64'h2000;
        record.account = ACCOUNT_FIELD_WIDTH'(random_account());
        record.instrument = INSTRUMENT_FIELD_WIDTH'(random_instrument());
        record.quantity = QUANTITY_WIDTH'($urandom_range(1, 50));
        record.price = PRICE_WIDTH'(random_price());
        return record;
      end
      entry = model.entry_of(keys[$urandom_range(0, keys.size()-1)]);
      leaves = longint'(entry.live.leaves);
      record.session = SESSION_FIELD_WIDTH'(entry.session);
      record.client_order_id = entry.client_order_id;
      record.account = entry.account;
      record.instrument = entry.instrument;
      record.price = entry.live.price;
      record.request = ORDER_NEW;
      if (chance(3)) record.account = ACCOUNT_FIELD_WIDTH'(random_account());
      if (entry.cancel_pending && draw < 55) begin
        record.event_type = draw < 40 ? REPORT_CANCEL_ACK : REPORT_REJECT;
        record.request = ORDER_CANCEL;
      end else if (entry.replace_pending && draw < 50) begin
        longint price = requested_price.exists(
            entry.client_order_id
        ) ? requested_price[entry.client_order_id] : longint'(entry.live.price);
        record.request = ORDER_REPLACE;
        if (draw < 35) begin
          record.event_type = REPORT_ACK;
          record.price = PRICE_WIDTH'(price);
          record.quantity = chance(10) ? '0 : entry.requested.leaves;
        end else begin
          record.event_type = REPORT_REJECT;
          record.quantity   = entry.live.leaves;
        end
      end else if (draw < 15) begin
        record.event_type = REPORT_ACK;
        record.request = chance(80) ? ORDER_NEW : ORDER_CANCEL;
      end else if (draw < 55) begin
        record.event_type = REPORT_PARTIAL_FILL;
        record.quantity = QUANTITY_WIDTH'(leaves > 1 ? $urandom_range(1, 32'(leaves - 1)) : 1);
        record.price =
            PRICE_WIDTH'(longint'(entry.live.price) + longint'($urandom_range(0, 6)) - 3);
      end else if (draw < 75) begin
        record.event_type = REPORT_FULL_FILL;
        record.quantity   = entry.live.leaves;
        if (chance(10))
          record.quantity = entry.live.leaves + QUANTITY_WIDTH'($urandom_range(1, 20));
      end else if (draw < 88) begin
        record.event_type = REPORT_UNSOLICITED;
      end else if (draw < 94) begin
        record.event_type = REPORT_REJECT;
      end else begin
        record.event_type = REPORT_CANCEL_ACK;
        record.request = ORDER_CANCEL;
      end
      if (chance(2)) record.framing_error = 1'b1;
      if (chance(2)) record.bad_field = 1'b1;
      return record;
    endfunction

    // The steps of one window, in the order they apply.
    function void next_window(ref step_t steps[$]);
      step_t order_step;
      step_t report_step;
      bit has_order = chance(85);
      bit has_report = chance(80);
      int order_phase = $urandom_range(0, PHASES - 1);
      int report_phase = $urandom_range(0, PHASES - 1);
      steps.delete();
      tod += TOD_PER_WINDOW;
      if (chance(1)) tod += 64'd50_000;

      // Executed notional only grows, so a tight account's is cleared by a register write now
      // and then. The window has no order, so the row is the model's state at the write.
      windows++;
      if (windows % CREDIT_RESET_WINDOWS == 0) begin
        int account = ACCOUNT_RANDOM_FIRST + ACCOUNT_RANDOM_COUNT - 1 -
            (windows / CREDIT_RESET_WINDOWS) % ACCOUNT_RANDOM_TIGHT;
        account_state_t state = model.read_account_state(account);
        state.executed_notional = '0;
        report_step.kind = STEP_ACCESS;
        report_step.same_window = 1'b0;
        report_step.record = LANE_IDLE;
        report_step.record.kind = EVENT_ACCESS;
        report_step.record.arrival_phase = PHASE_WIDTH'(PHASES - 1);
        report_step.record.access.table_id = TABLE_ACCOUNT_STATE;
        report_step.record.access.row = 24'(account);
        report_step.record.access.write = 1'b1;
        report_step.static_reason = REASON_NONE;
        report_step.session_rate = 1'b0;
        report_step.hand_given = 1'b0;
        report_step.hand_reason = REASON_NONE;
        report_step.write_row = (TABLE_DATA_WORDS * 32)'(state);
        report_step.label = "random credit reset";
        steps.push_back(report_step);
        return;
      end
      if (has_order) begin
        order_step.kind = STEP_ORDER;
        order_step.record = random_order(order_step.static_reason, order_step.session_rate);
        order_step.record.tod = tod + TOD_WIDTH'(order_phase * 2);
        if (chance(1)) order_step.record.tod = tod - 64'd3000;
        order_step.record.arrival_phase = PHASE_WIDTH'(order_phase);
        order_step.hand_given = 1'b0;
        order_step.write_row = '0;
        order_step.label = "random order";
      end
      if (has_report) begin
        report_step.kind = STEP_REPORT;
        report_step.record = random_report();
        report_step.record.tod = tod + TOD_WIDTH'(report_phase * 2);
        report_step.record.arrival_phase = PHASE_WIDTH'(report_phase);
        report_step.static_reason = REASON_NONE;
        report_step.hand_given = 1'b0;
        report_step.write_row = '0;
        report_step.label = "random report";
      end
      if (!has_report && chance(20)) begin
        has_report = 1'b1;
        report_phase = PHASES - 1;
        report_step.kind = STEP_ACCESS;
        report_step.record = LANE_IDLE;
        report_step.record.kind = EVENT_ACCESS;
        report_step.record.arrival_phase = PHASE_WIDTH'(report_phase);
        if (chance(50)) begin
          report_step.record.access.table_id = TABLE_POSITION;
          report_step.record.access.row =
              24'(position_set_of(random_account(), random_instrument()));
          report_step.record.access.way = WAY_WIDTH'($urandom_range(0, WAYS - 1));
        end else begin
          report_step.record.access.table_id = TABLE_ACCOUNT_STATE;
          report_step.record.access.row = 24'(random_account());
        end
        report_step.static_reason = REASON_NONE;
        report_step.hand_given = 1'b0;
        report_step.write_row = '0;
        report_step.label = "random read";
      end
      if (has_report && (!has_order || report_phase <= order_phase)) begin
        steps.push_back(report_step);
        if (has_order) steps.push_back(order_step);
      end else if (has_order) begin
        steps.push_back(order_step);
        if (has_report) steps.push_back(report_step);
      end
      for (int index = 1; index < steps.size(); index++) steps[index].same_window = 1'b1;
      if (steps.size() > 0) steps[0].same_window = 1'b0;
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
