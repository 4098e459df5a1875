module erd_exposure_tb;
  import erd_pkg::*;

  // KNOBS
  localparam int unsigned FIRST_WINDOW = 80;  // after the init sequence
  localparam int unsigned RANDOM_WINDOWS = 4000;
  localparam int unsigned INIT_START = 4;
  localparam int unsigned MODEL_ACCOUNTS = 6;  // accounts 0 to 5 carry the traffic

  localparam bit [127:0] ONE_TOKEN = 128'd1 << TOKEN_FRACTION_WIDTH;
  localparam bit [127:0] NOTIONAL_RANGE = 128'd1 << NOTIONAL_WIDTH;
  localparam bit [127:0] NOTIONAL_TOP = NOTIONAL_RANGE - 128'd1;
  // The bucket refill is given saturated at 2^48, above any level a 16-bit burst allows.
  localparam bit [127:0] REFILL_CAP = 128'd1 << TOKEN_WIDTH;
  localparam int unsigned ORDER_KEY_WIDTH = SESSION_INDEX_WIDTH + COID_WIDTH;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle_index;  // cycle since reset release, phase = cycle_index % 4

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DESIGN PORTS
  lane_t ingress_all_order_w2;
  lane_t ingress_all_order_w3;
  lane_t ingress_all_order_w4;
  lane_t ingress_all_report_w2;
  lane_t ingress_all_report_w3;
  lane_t ingress_all_report_w4;
  logic regs_all_init_active_q;
  logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q;
  instrument_row_t tables_all_order_instrument_w2;
  account_row_t tables_all_order_account_w2;
  report_products_t mul_all_report_products_w4;
  reservation_t otable_expo_order_reservation_l2;
  reservation_t otable_expo_report_reject_l2;
  reservation_t otable_expo_report_accept_l2;
  logic otable_expo_same_entry_l2;
  release_t otable_expo_release_l2;
  logic [TOKEN_WIDTH:0] kill_expo_refill_l1;
  logic [TOD_WIDTH-1:0] expo_kill_bucket_time_w3;
  logic eval_expo_accept_l4;
  logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q;
  exposure_flags_t expo_eval_flags_l3;
  audit_figures_t expo_audit_order_figures_l5;
  audit_figures_t expo_audit_report_figures_l5;
  logic expo_regs_read_valid_l5;
  logic [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_l5;

  erd_exposure u_exposure (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .ingress_all_order_w2            (ingress_all_order_w2),
      .ingress_all_order_w3            (ingress_all_order_w3),
      .ingress_all_order_w4            (ingress_all_order_w4),
      .ingress_all_report_w2           (ingress_all_report_w2),
      .ingress_all_report_w3           (ingress_all_report_w3),
      .ingress_all_report_w4           (ingress_all_report_w4),
      .regs_all_init_active_q          (regs_all_init_active_q),
      .regs_all_init_row_q             (regs_all_init_row_q),
      .tables_all_order_instrument_w2  (tables_all_order_instrument_w2),
      .tables_all_order_account_w2     (tables_all_order_account_w2),
      .mul_all_report_products_w4      (mul_all_report_products_w4),
      .otable_expo_order_reservation_l2(otable_expo_order_reservation_l2),
      .otable_expo_report_reject_l2    (otable_expo_report_reject_l2),
      .otable_expo_report_accept_l2    (otable_expo_report_accept_l2),
      .otable_expo_same_entry_l2       (otable_expo_same_entry_l2),
      .otable_expo_release_l2          (otable_expo_release_l2),
      .kill_expo_refill_l1             (kill_expo_refill_l1),
      .expo_kill_bucket_time_w3        (expo_kill_bucket_time_w3),
      .eval_expo_accept_l4             (eval_expo_accept_l4),
      .regs_state_write_row_q          (regs_state_write_row_q),
      .expo_eval_flags_l3              (expo_eval_flags_l3),
      .expo_audit_order_figures_l5     (expo_audit_order_figures_l5),
      .expo_audit_report_figures_l5    (expo_audit_report_figures_l5),
      .expo_regs_read_valid_l5         (expo_regs_read_valid_l5),
      .expo_regs_read_row_l5           (expo_regs_read_row_l5)
  );

  // RESULTS
  int unsigned passed;
  int unsigned failed;
  int unsigned fail_prints = 40;  // +FAIL_PRINTS=n

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= fail_prints) $display("FAIL cycle %0d: %s", cycle_index, what);
    end
  endfunction

  // NOISE
  // Inputs outside their valid cycles, and rows of windows without an order, carry random bits.
  localparam int unsigned NOISE_WIDTH = 1024;
  localparam int unsigned RESERVATION_WIDTH = $bits(reservation_t);
  localparam int unsigned RELEASE_WIDTH = $bits(release_t);

  function automatic logic [NOISE_WIDTH-1:0] noise();
    logic [NOISE_WIDTH-1:0] bits;
    for (int word = 0; word < NOISE_WIDTH / 32; word++) bits[32*word+:32] = $urandom;
    return bits;
  endfunction

  // REFERENCE MODEL
  // Written from the interface specification: positions, account state, open orders as far as
  // they reserve exposure, the loop checks and the account bucket. Numbers are kept in 128 bits
  // so that no sum of the specification's terms can wrap.
  typedef struct {
    bit valid;
    bit touched;  // written since init, so a freed row may hold old fields
    bit [15:0] account;
    bit [15:0] instrument;
    longint net;
    longint open_buy;
    longint open_sell;
  } model_position_t;

  typedef struct {
    bit [127:0] open_notional;
    bit [127:0] executed;
    bit [127:0] level;
    bit [63:0]  bucket_time;
  } model_account_t;

  typedef struct {
    bit [15:0] account;
    bit [15:0] instrument;
    bit sell;
    bit [127:0] live_leaves;
    bit [127:0] unit_notional;
    bit [127:0] live_notional;
    bit [127:0] requested_leaves;
    bit [127:0] requested_notional;
    bit replace_pending;
    bit cancel_pending;
  } model_order_t;

  class model_state;
    model_position_t positions[POSITION_SETS*WAYS];
    model_account_t accounts[ACCOUNTS];
    model_order_t orders[bit [ORDER_KEY_WIDTH-1:0]];
    int unsigned set_used[OPEN_SETS];

    function model_state copy();
      copy = new this;
    endfunction
  endclass

  // STIMULUS INTENTS
  typedef struct {
    bit present;
    logic [7:0] order_type;
    bit sell;
    int unsigned session;
    int unsigned account;
    int unsigned instrument;
    logic [63:0] id;
    logic signed [PRICE_WIDTH-1:0] price;
    logic [31:0] quantity;
    int unsigned phase;
    bit framing_error;
    bit bad_field;
    bit other_reject;  // a static or rate reason decided outside the unit
    bit own_tod;
    logic [63:0] tod;
  } order_intent_t;

  typedef struct {
    event_kind_e kind;
    logic [7:0] report_type;
    logic [7:0] request;
    int unsigned session;
    int unsigned account;
    int unsigned instrument;
    logic [63:0] id;
    logic signed [PRICE_WIDTH-1:0] price;
    logic [31:0] quantity;
    int unsigned phase;
    bit framing_error;
    bit bad_field;
    access_t access;
    logic [TABLE_DATA_WORDS*32-1:0] image;
  } lane_intent_t;

  // WINDOW RECORDS
  typedef struct {
    lane_t order;
    lane_t report;
    instrument_row_t instrument_row;
    account_row_t account_row;
    report_products_t products;
    reservation_t order_reservation;
    reservation_t report_reject;
    reservation_t report_accept;
    logic same_entry;
    release_t release_pair;
    logic [TOKEN_WIDTH:0] refill;
    logic accept;
    bit writes;
    logic [TABLE_DATA_WORDS*32-1:0] write_row;
    bit check_flags;
    exposure_flags_t flags;
    bit check_order_figures;
    audit_figures_t order_figures;
    bit check_report_figures;
    audit_figures_t report_figures;
    bit reads;
    bit read_valid_bit_only;
    logic [ACCOUNT_STATE_WIDTH-1:0] read_row;
    bit check_bucket_time;
    logic [63:0] bucket_time;
    string label;
  } window_t;

  // SCENARIO
  // The model, the configuration and the generated windows live in one object, so that its
  // methods are compiled once instead of being inlined at every call.
  class exposure_scenario;
    bit debug_windows;

    function new();
      debug_windows  = $test$plusargs("DEBUG_WINDOWS");
      expected_state = new();
      foreach (expected_state.accounts[account]) expected_state.accounts[account] = '{default: 0};
      foreach (expected_state.positions[slot]) expected_state.positions[slot] = '{default: 0};
      foreach (expected_state.set_used[set]) expected_state.set_used[set] = 0;
      foreach (bucket_time_after_1[account]) bucket_time_after_1[account] = '0;
      bucket_time_after_2 = bucket_time_after_1;
      configure();
    endfunction

    function void summary();
      $display(
          "exposure: %0d windows, %0d orders, %0d accepted, %0d same-entry rounds, %0d order-first rounds on one entry",
          next_window - FIRST_WINDOW, count_orders, count_accepts, count_same_entry,
          count_order_first_same_entry);
      $display(
          "exposure: flags set_full %0d ssr %0d long %0d short %0d overflow %0d credit %0d rate %0d",
          count_flags[0], count_flags[1], count_flags[2], count_flags[3], count_flags[4],
          count_flags[5], count_flags[6]);
      $display("exposure: %0d reports hit, %0d saturated executed sums, %0d reads, %0d writes",
               count_reports_hit, count_saturated, count_reads, count_writes);
    endfunction

    function logic [NOISE_WIDTH-1:0] random_bits();
      logic [NOISE_WIDTH-1:0] bits;
      for (int word = 0; word < NOISE_WIDTH / 32; word++) bits[32*word+:32] = $urandom;
      return bits;
    endfunction

    // Set index: bit i of the key goes into index bit i mod b.
    function int unsigned fold(bit [127:0] key, int unsigned key_bits, int unsigned index_bits);
      int unsigned index = 0;
      for (int unsigned i = 0; i < key_bits; i++) if (key[i]) index ^= 1 << (i % index_bits);
      return index;
    endfunction

    function int unsigned position_set(bit [15:0] account, bit [15:0] instrument);
      return fold({96'b0, account, instrument}, 32, POSITION_SET_WIDTH);
    endfunction

    function int unsigned order_set(bit [ORDER_KEY_WIDTH-1:0] key);
      return fold({59'b0, key}, ORDER_KEY_WIDTH, OPEN_SET_WIDTH);
    endfunction

    function bit [127:0] magnitude(logic signed [PRICE_WIDTH-1:0] price);
      return price < 0 ? 128'(-price) : 128'(price);
    endfunction

    function bit [127:0] saturate(bit [127:0] value);
      return value > NOTIONAL_TOP ? NOTIONAL_TOP : value;
    endfunction

    function bit [127:0] larger(bit [127:0] a, bit [127:0] b);
      return a > b ? a : b;
    endfunction

    function bit [127:0] reserved_quantity(model_order_t entry);
      return entry.replace_pending ? larger(entry.live_leaves, entry.requested_leaves) :
          entry.live_leaves;
    endfunction

    function bit [127:0] reserved_notional(model_order_t entry);
      return entry.replace_pending ? larger(entry.live_notional, entry.requested_notional) :
          entry.live_notional;
    endfunction

    function bit find_position(model_state state, bit [15:0] account, bit [15:0] instrument,
                               output int unsigned slot);
      int unsigned set = position_set(account, instrument);
      for (int unsigned way = 0; way < WAYS; way++) begin
        slot = set * WAYS + way;
        if (state.positions[slot].valid && state.positions[slot].account == account &&
            state.positions[slot].instrument == instrument)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit free_position(model_state state, bit [15:0] account, bit [15:0] instrument,
                               output int unsigned slot);
      int unsigned set = position_set(account, instrument);
      for (int unsigned way = 0; way < WAYS; way++) begin
        slot = set * WAYS + way;
        if (!state.positions[slot].valid) return 1'b1;
      end
      return 1'b0;
    endfunction

    function model_position_t position_of(model_state state, bit [15:0] account,
                                          bit [15:0] instrument);
      model_position_t empty = '{default: 0};
      int unsigned slot;
      if (find_position(state, account, instrument, slot)) return state.positions[slot];
      return empty;
    endfunction

    function logic signed [POSITION_WIDTH-1:0] worst_case(model_position_t position, bit sell);
      longint worst = sell ? position.open_sell - position.net : position.net + position.open_buy;
      return worst[POSITION_WIDTH-1:0];
    endfunction

    function bit [NOTIONAL_WIDTH-1:0] credit_used(model_state state, bit [15:0] account);
      bit [127:0] used = saturate(
          state.accounts[account].open_notional + state.accounts[account].executed
      );
      return used[NOTIONAL_WIDTH-1:0];
    endfunction

    // Moves the open quantity of one side and frees the entry once it holds nothing.
    function void move_position(model_state state, bit [15:0] account, bit [15:0] instrument,
                                bit sell, longint quantity_change, longint net_change);
      int unsigned slot;
      if (!find_position(state, account, instrument, slot)) begin
        if (!free_position(state, account, instrument, slot)) begin
          $display("MODEL: no position way for account %0d instrument %0d", account, instrument);
          return;
        end
        state.positions[slot] = '{default: 0};
        state.positions[slot].valid = 1'b1;
        state.positions[slot].account = account;
        state.positions[slot].instrument = instrument;
      end
      state.positions[slot].touched = 1'b1;
      if (sell) state.positions[slot].open_sell += quantity_change;
      else state.positions[slot].open_buy += quantity_change;
      state.positions[slot].net += net_change;
      if (state.positions[slot].net == 0 && state.positions[slot].open_buy == 0 &&
          state.positions[slot].open_sell == 0)
        state.positions[slot].valid = 1'b0;
    endfunction

    // CONFIGURATION
    instrument_row_t instrument_rows[int unsigned];
    account_row_t account_rows[ACCOUNTS];

    function instrument_row_t instrument_row_of(int unsigned instrument);
      instrument_row_t row;
      if (instrument_rows.exists(instrument)) return instrument_rows[instrument];
      row = '0;
      row.valid = 1'b1;
      row.multiplier = 24'(1 + instrument % 5);
      row.tick_size = 32'd1;
      row.lot_size = 32'd1;
      return row;
    endfunction

    window_t windows[int];
    int unsigned next_window = FIRST_WINDOW;
    model_state expected_state;
    logic [63:0] window_tod = 64'd1_000;
    logic [63:0] bucket_time_after_1[ACCOUNTS];  // after the window before the last generated
    logic [63:0] bucket_time_after_2[ACCOUNTS];

    // Counts of what the traffic reached
    int unsigned count_orders;
    int unsigned count_accepts;
    int unsigned count_flags[7];
    int unsigned count_same_entry;
    int unsigned count_reports_hit;
    int unsigned count_saturated;
    int unsigned count_reads;
    int unsigned count_writes;
    int unsigned count_order_first_same_entry;

    function lane_t order_lane(order_intent_t intent, logic [63:0] tod);
      lane_t lane = '0;
      if (!intent.present) return lane;
      lane.kind = EVENT_ORDER;
      lane.event_type = intent.order_type;
      lane.side = intent.bad_field ? 8'd2 : 8'(intent.sell);
      lane.session = 8'(intent.session);
      lane.account = 16'(intent.account);
      lane.instrument = 16'(intent.instrument);
      lane.client_order_id = intent.id;
      lane.price = intent.price;
      lane.quantity = intent.quantity;
      lane.tod = tod;
      lane.arrival_phase = PHASE_WIDTH'(intent.phase);
      lane.framing_error = intent.framing_error;
      lane.bad_field = intent.bad_field;
      lane.sequence_number = 32'($urandom);
      return lane;
    endfunction

    function lane_t report_lane(lane_intent_t intent, logic [63:0] tod);
      lane_t lane = '0;
      lane.kind = intent.kind;
      if (intent.kind == EVENT_NONE) return lane;
      lane.event_type = intent.report_type;
      lane.request = intent.request;
      lane.session = 8'(intent.session);
      lane.account = 16'(intent.account);
      lane.instrument = 16'(intent.instrument);
      lane.client_order_id = intent.id;
      lane.price = intent.price;
      lane.quantity = intent.quantity;
      lane.tod = tod;
      lane.arrival_phase = intent.kind == EVENT_REPORT ? PHASE_WIDTH'(intent.phase) : 2'd3;
      lane.framing_error = intent.framing_error;
      lane.bad_field = intent.bad_field;
      lane.access = intent.access;
      return lane;
    endfunction

    // ORDER STEP
    // Evaluates the order on `state`, the state just before it, and applies it when accepted. The
    // reservation is what the order table hands the unit, and the decision is the gate's.
    typedef struct {
      bit well_formed;
      bit matched;
      bit ot_reason;
      reservation_t reservation;
      exposure_flags_t flags;
      bit accept;
      audit_figures_t figures;
      logic [TOKEN_WIDTH:0] refill;
    } order_result_t;

    function order_result_t order_step(
        model_state state, order_intent_t intent, logic [63:0] tod, account_row_t account_row,
        bit same_entry, reservation_t report_reservation, bit apply_anyway, bit apply_decision);
      order_result_t result;
      instrument_row_t instrument_row = instrument_row_of(intent.instrument);
      bit [ORDER_KEY_WIDTH-1:0] key = {intent.session[SESSION_INDEX_WIDTH-1:0], intent.id};
      bit exists = state.orders.exists(key);
      model_order_t entry;
      bit [127:0] unit_notional = magnitude(intent.price) * 128'(instrument_row.multiplier);
      bit [127:0] notional = 128'(intent.quantity) * unit_notional;
      bit [127:0] quantity_before;
      bit [127:0] notional_before;
      bit [127:0] quantity_after;
      bit [127:0] notional_after;
      bit [127:0] delta_quantity;
      bit [127:0] delta_notional;
      bit check_position;
      bit check_credit;
      bit is_new = intent.order_type == ORDER_NEW;
      bit is_replace = intent.order_type == ORDER_REPLACE;
      bit is_cancel = intent.order_type == ORDER_CANCEL;
      model_position_t position;
      int unsigned slot;
      bit position_found;
      bit way_free;
      model_account_t account;
      bit [127:0] level;
      bit [127:0] credit;
      bit [63:0] elapsed;
      bit [127:0] amount;
      bit sell;

      result = '{default: 0};
      result.well_formed = !intent.framing_error && !intent.bad_field;
      entry = exists ? state.orders[key] : '{default: 0};
      result.matched = !is_new && exists && entry.account == 16'(intent.account) &&
          entry.instrument == 16'(intent.instrument);
      if (is_new) result.ot_reason = exists || state.set_used[order_set(key)] == WAYS;
      else
        result.ot_reason = !result.matched || entry.cancel_pending ||
            (is_replace && entry.replace_pending);

      // RESERVATION
      sell = result.matched ? entry.sell : intent.sell;
      quantity_before = result.matched ? reserved_quantity(entry) : '0;
      notional_before = result.matched ? reserved_notional(entry) : '0;
      quantity_after = quantity_before;
      notional_after = notional_before;
      if (is_new) begin
        quantity_after = 128'(intent.quantity);
        notional_after = notional;
      end else if (is_replace && result.matched) begin
        quantity_after = larger(entry.live_leaves, 128'(intent.quantity));
        notional_after = larger(entry.live_notional, notional);
      end
      result.reservation = '0;
      result.reservation.applies = is_new || result.matched;
      result.reservation.sell = sell;
      result.reservation.quantity_before = QUANTITY_WIDTH'(quantity_before);
      result.reservation.quantity_after = QUANTITY_WIDTH'(quantity_after);
      result.reservation.quantity_increase = quantity_after > quantity_before;
      result.reservation.notional_before = NOTIONAL_WIDTH'(notional_before);
      result.reservation.notional_base = NOTIONAL_WIDTH'(notional_after);
      result.reservation.notional_increase = notional_after > notional_before;
      if (same_entry && result.matched && is_replace) begin
        // Befores are the report's, and a fill's release is carried into the replace's after.
        result.reservation.quantity_before = report_reservation.quantity_before;
        result.reservation.notional_before = report_reservation.notional_before;
        if (report_reservation.notional_release) begin
          result.reservation.notional_release = 1'b1;
          result.reservation.notional_floored = 1'b1;
          result.reservation.notional_base = report_reservation.notional_base;
          result.reservation.notional_floor = NOTIONAL_WIDTH'(notional);
          result.reservation.notional_increase = 1'b0;
        end
      end

      // LOOP FLAGS
      delta_quantity = quantity_after > quantity_before ? quantity_after - quantity_before : '0;
      delta_notional = notional_after > notional_before ? notional_after - notional_before : '0;
      check_position = is_new || (is_replace && result.matched && delta_quantity != 0);
      check_credit = is_new || (is_replace && result.matched && delta_notional != 0);
      position_found = find_position(state, 16'(intent.account), 16'(intent.instrument), slot);
      way_free = free_position(state, 16'(intent.account), 16'(intent.instrument), slot);
      position = position_of(state, 16'(intent.account), 16'(intent.instrument));
      account = state.accounts[intent.account];
      credit = account.open_notional + account.executed + delta_notional;
      result.flags = '0;
      result.flags.set_full = is_new && !position_found && !way_free;
      result.flags.short_sell_restricted = check_position && sell &&
          instrument_row.short_sell_restricted[account_row.account_class] &&
          position.open_sell + longint'(delta_quantity) - position.net > 0;
      result.flags.long_limit = check_position && !sell &&
          position.net + position.open_buy + longint'(delta_quantity) >
          longint'(account_row.long_limit);
      result.flags.short_limit = check_position && sell &&
          position.open_sell + longint'(delta_quantity) - position.net >
          longint'(account_row.short_limit);
      result.flags.credit_overflow = check_credit && credit >= NOTIONAL_RANGE;
      result.flags.credit_limit = check_credit && credit > 128'(account_row.credit_limit);

      // BUCKET
      elapsed = tod - account.bucket_time;
      amount = elapsed[63] ? '0 : 128'(elapsed) * 128'(account_row.rate);
      if (amount > REFILL_CAP) amount = REFILL_CAP;
      result.refill = result.well_formed ? (TOKEN_WIDTH + 1)'(amount) : '0;
      level = account.level + amount;
      if (level > (128'(account_row.burst) << TOKEN_FRACTION_WIDTH))
        level = 128'(account_row.burst) << TOKEN_FRACTION_WIDTH;
      result.flags.account_rate = (is_new || is_replace) && level < ONE_TOKEN;

      // The forced outcomes give the report's reservation for either decision of an earlier order.
      result.accept = result.well_formed && !result.ot_reason &&
          (apply_anyway ? apply_decision && !result.flags.set_full :
                        !intent.other_reject && result.flags == '0);

      // FIGURES BEFORE
      result.figures.position_before = worst_case(position, sell);
      result.figures.credit_before = credit_used(state, 16'(intent.account));

      // APPLY
      if (result.accept && is_new) begin
        model_order_t inserted = '{default: 0};
        inserted.account = 16'(intent.account);
        inserted.instrument = 16'(intent.instrument);
        inserted.sell = intent.sell;
        inserted.live_leaves = 128'(intent.quantity);
        inserted.unit_notional = unit_notional;
        inserted.live_notional = notional;
        state.orders[key] = inserted;
        state.set_used[order_set(key)]++;
      end else if (result.accept && is_replace) begin
        entry.replace_pending = 1'b1;
        entry.requested_leaves = 128'(intent.quantity);
        entry.requested_notional = notional;
        state.orders[key] = entry;
      end else if (result.accept && is_cancel) begin
        entry.cancel_pending = 1'b1;
        state.orders[key] = entry;
      end
      if (result.accept && !is_cancel) begin
        move_position(state, 16'(intent.account), 16'(intent.instrument), sell,
                      longint'(quantity_after) - longint'(quantity_before), 0);
        state.accounts[intent.account].open_notional =
            state.accounts[intent.account].open_notional + notional_after - notional_before;
      end
      if (result.well_formed) begin
        state.accounts[intent.account].level = level - (result.accept && !is_cancel ? ONE_TOKEN : '0);
        state.accounts[intent.account].bucket_time = tod;
      end

      // FIGURES AFTER
      position = position_of(state, 16'(intent.account), 16'(intent.instrument));
      result.figures.position_after = result.accept ? worst_case(position, sell) :
          result.figures.position_before;
      result.figures.credit_after = result.accept ? credit_used(state, 16'(intent.account)) :
          result.figures.credit_before;
      return result;
    endfunction

    // REPORT STEP
    typedef struct {
      bit hit;
      bit [127:0] fill_release;  // f x U of the entry hit
      reservation_t reservation;
      audit_figures_t figures;
      bit saturated;
    } report_result_t;

    function report_result_t report_step(model_state state, lane_intent_t intent);
      report_result_t result;
      bit [ORDER_KEY_WIDTH-1:0] key = {intent.session[SESSION_INDEX_WIDTH-1:0], intent.id};
      model_order_t entry;
      instrument_row_t instrument_row = instrument_row_of(intent.instrument);
      bit [127:0] quantity = 128'(intent.quantity);
      bit [127:0] quantity_before;
      bit [127:0] notional_before;
      bit [127:0] live_notional_before;
      bit [127:0] quantity_after;
      bit [127:0] notional_after;
      bit [127:0] executed;
      bit is_fill;
      bit close;
      model_position_t position;
      longint net_change;

      result = '{default: 0};
      if (intent.kind != EVENT_REPORT || intent.framing_error || intent.bad_field) return result;
      result.hit = intent.session < SESSIONS && state.orders.exists(key) &&
          state.orders[key].account == 16'(intent.account) &&
          state.orders[key].instrument == 16'(intent.instrument);
      if (!result.hit) return result;

      entry = state.orders[key];
      quantity_before = reserved_quantity(entry);
      notional_before = reserved_notional(entry);
      live_notional_before = entry.live_notional;
      result.fill_release = quantity * entry.unit_notional;
      position = position_of(state, entry.account, entry.instrument);
      result.figures.position_before = worst_case(position, entry.sell);
      result.figures.credit_before = credit_used(state, entry.account);

      is_fill = intent.report_type == REPORT_PARTIAL_FILL || intent.report_type == REPORT_FULL_FILL;
      close = 1'b0;
      net_change = 0;
      case (intent.report_type)
        REPORT_ACK, REPORT_REJECT: begin
          if (intent.request == ORDER_REPLACE) begin
            bit [127:0] carried_unit = magnitude(intent.price) * 128'(instrument_row.multiplier);
            entry.live_leaves = quantity;
            entry.unit_notional = carried_unit;
            entry.live_notional = quantity * carried_unit;
            entry.replace_pending = 1'b0;
            close = quantity == 0;
          end else if (intent.request == ORDER_NEW) begin
            close = intent.report_type == REPORT_REJECT;
          end else if (intent.report_type == REPORT_REJECT) begin
            entry.cancel_pending = 1'b0;
          end
        end
        REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
          net_change = entry.sell ? -longint'(quantity) : longint'(quantity);
          executed = state.accounts[entry.account].executed +
              quantity * magnitude(intent.price) * 128'(instrument_row.multiplier);
          result.saturated = executed > NOTIONAL_TOP;
          state.accounts[entry.account].executed = saturate(executed);
          if (quantity >= entry.live_leaves) begin
            entry.live_leaves   = '0;
            entry.live_notional = '0;
          end else begin
            entry.live_leaves   = entry.live_leaves - quantity;
            entry.live_notional = entry.live_notional - quantity * entry.unit_notional;
          end
          close = entry.live_leaves == 0 && !entry.replace_pending;
        end
        default: close = 1'b1;
      endcase
      quantity_after = close ? '0 : reserved_quantity(entry);
      notional_after = close ? '0 : reserved_notional(entry);
      if (close) begin
        state.orders.delete(key);
        state.set_used[order_set(key)]--;
      end else begin
        state.orders[key] = entry;
      end
      move_position(state, entry.account, entry.instrument, entry.sell,
                    longint'(quantity_after) - longint'(quantity_before), net_change);
      state.accounts[entry.account].open_notional =
          state.accounts[entry.account].open_notional + notional_after - notional_before;

      // A fill's after is max(live N - f x U, floor), the floor being the requested N of a pending
      // replace, else 0.
      result.reservation = '0;
      result.reservation.applies = 1'b1;
      result.reservation.sell = entry.sell;
      result.reservation.quantity_before = QUANTITY_WIDTH'(quantity_before);
      result.reservation.quantity_after = QUANTITY_WIDTH'(quantity_after);
      result.reservation.quantity_increase = quantity_after > quantity_before;
      result.reservation.notional_before = NOTIONAL_WIDTH'(notional_before);
      if (is_fill) begin
        result.reservation.notional_base = NOTIONAL_WIDTH'(live_notional_before);
        result.reservation.notional_release = 1'b1;
        result.reservation.notional_floored = 1'b1;
        result.reservation.notional_floor = entry.replace_pending ?
            NOTIONAL_WIDTH'(entry.requested_notional) : '0;
      end else begin
        result.reservation.notional_base = NOTIONAL_WIDTH'(notional_after);
        result.reservation.notional_increase = notional_after > notional_before;
      end

      position = position_of(state, entry.account, entry.instrument);
      result.figures.position_after = worst_case(position, entry.sell);
      result.figures.credit_after = credit_used(state, entry.account);
      return result;
    endfunction

    // ACCESS STEP
    function void access_step(model_state state, lane_intent_t intent, inout window_t window);
      int unsigned slot;
      position_entry_t entry;
      account_state_t row;
      if (intent.kind != EVENT_ACCESS) return;
      slot = int'(intent.access.row) * WAYS + int'(intent.access.way);
      if (intent.access.write) begin
        window.writes = 1'b1;
        window.write_row = intent.image;
        count_writes++;
        if (intent.access.table_id == TABLE_POSITION) begin
          entry = intent.image[POSITION_ENTRY_WIDTH-1:0];
          state.positions[slot].valid = entry.valid;
          state.positions[slot].touched = 1'b1;
          state.positions[slot].account = entry.account;
          state.positions[slot].instrument = entry.instrument;
          state.positions[slot].net = longint'(entry.net);
          state.positions[slot].open_buy = longint'(entry.open_buy);
          state.positions[slot].open_sell = longint'(entry.open_sell);
        end else begin
          row = intent.image[ACCOUNT_STATE_WIDTH-1:0];
          state.accounts[intent.access.row].open_notional = 128'(row.open_notional);
          state.accounts[intent.access.row].executed = 128'(row.executed_notional);
          state.accounts[intent.access.row].level = 128'(row.bucket_level);
          state.accounts[intent.access.row].bucket_time = row.bucket_time;
        end
        return;
      end
      window.reads = 1'b1;
      count_reads++;
      window.read_row = '0;
      if (intent.access.table_id == TABLE_POSITION) begin
        entry = '0;
        entry.valid = state.positions[slot].valid;
        entry.account = state.positions[slot].account;
        entry.instrument = state.positions[slot].instrument;
        entry.net = POSITION_WIDTH'(state.positions[slot].net);
        entry.open_buy = POSITION_WIDTH'(state.positions[slot].open_buy);
        entry.open_sell = POSITION_WIDTH'(state.positions[slot].open_sell);
        if (!entry.valid) entry = '0;
        window.read_row[POSITION_ENTRY_WIDTH-1:0] = entry;
        window.read_valid_bit_only = !state.positions[slot].valid && state.positions[slot].touched;
      end else begin
        row.open_notional = NOTIONAL_WIDTH'(state.accounts[intent.access.row].open_notional);
        row.executed_notional = NOTIONAL_WIDTH'(state.accounts[intent.access.row].executed);
        row.bucket_level = TOKEN_WIDTH'(state.accounts[intent.access.row].level);
        row.bucket_time = state.accounts[intent.access.row].bucket_time;
        window.read_row = row;
      end
    endfunction

    // WINDOW GENERATION
    // Applies the events of one window in arrival order, a report-lane event first on a tie, and
    // records the unit's inputs and the expected results.
    task add_window(order_intent_t order, lane_intent_t lane, string label = "");
      window_t window;
      order_result_t order_result;
      report_result_t report_result;
      report_result_t report_other;
      model_state accepted_state;
      model_state rejected_state;
      logic [63:0] order_tod;
      bit report_first;
      bit [127:0] fill_release;
      bit have_release;
      bit [127:0] split;
      instrument_row_t report_instrument;

      window = '{default: 0};
      window.label = label;
      order_tod = order.own_tod ? order.tod : window_tod + 64'(order.phase);
      window.order = order_lane(order, order_tod);
      window.report = report_lane(lane, window_tod + 64'(lane.phase));
      window.instrument_row = order.present ? instrument_row_of(order.instrument) :
          INSTRUMENT_ROW_WIDTH'(random_bits());
      window.account_row = order.present ? account_rows[order.account] : ACCOUNT_ROW_WIDTH'(random_bits());
      report_instrument = instrument_row_of(lane.instrument);
      window.products.executed_notional = NOTIONAL_WIDTH
          '(128'(lane.quantity) * magnitude(lane.price) * 128'(report_instrument.multiplier));
      window.products.live_notional = window.products.executed_notional;
      window.products.live_unit_notional =
          UNIT_NOTIONAL_WIDTH'(magnitude(lane.price) * 128'(report_instrument.multiplier));
      report_first = lane.kind != EVENT_NONE && (!order.present || lane_phase(lane) <= order.phase);
      have_release = 1'b0;
      fill_release = '0;

      if (window_check_bucket(order)) begin
        window.check_bucket_time = 1'b1;
        window.bucket_time = bucket_time_after_2[order.account];
      end

      if (report_first) begin
        report_result = report_step(expected_state, lane);
        access_step(expected_state, lane, window);
        window.report_reject = report_result.reservation;
        window.report_accept = report_result.reservation;
        if (report_result.hit) begin
          have_release = 1'b1;
          fill_release = report_result.fill_release;
        end
        if (order.present) begin
          bit [ORDER_KEY_WIDTH-1:0] order_key = {order.session[SESSION_INDEX_WIDTH-1:0], order.id};
          bit [ORDER_KEY_WIDTH-1:0] report_key = {lane.session[SESSION_INDEX_WIDTH-1:0], lane.id};
          // Raised for a replace of the entry the report hit. The unit must ignore it for a
          // cancel, which moves no reservation, so it is raised there at random.
          window.same_entry = report_result.hit && order.order_type != ORDER_NEW &&
              order_key == report_key && order.account == lane.account &&
              order.instrument == lane.instrument && expected_state.orders.exists(order_key) &&
              (order.order_type == ORDER_REPLACE || $urandom_range(1) == 0);
          order_result = order_step(
              expected_state,
              order,
              order_tod,
              window.account_row,
              window.same_entry,
              report_result.reservation,
              1'b0,
              1'b0
          );
        end
      end else begin
        if (order.present) begin
          accepted_state = expected_state.copy();
          rejected_state = expected_state.copy();
          order_result = order_step(expected_state, order, order_tod, window.account_row, 1'b0, '0,
                                    1'b0, 1'b0);
          void'(order_step(
              accepted_state, order, order_tod, window.account_row, 1'b0, '0, 1'b1, 1'b1
          ));
          void'(order_step(
              rejected_state, order, order_tod, window.account_row, 1'b0, '0, 1'b1, 1'b0
          ));
          report_result = report_step(expected_state, lane);
          report_other = report_step(order_result.accept ? rejected_state : accepted_state, lane);
          window.report_accept = order_result.accept ? report_result.reservation :
              report_other.reservation;
          window.report_reject = order_result.accept ? report_other.reservation :
              report_result.reservation;
          if (report_result.hit) begin
            have_release = 1'b1;
            fill_release = report_result.fill_release;
          end else if (report_other.hit) begin
            have_release = 1'b1;
            fill_release = report_other.fill_release;
          end
          if (report_result.hit && window.report_accept != window.report_reject)
            count_order_first_same_entry++;
        end else begin
          report_result = report_step(expected_state, lane);
          window.report_reject = report_result.reservation;
          window.report_accept = report_result.reservation;
          if (report_result.hit) begin
            have_release = 1'b1;
            fill_release = report_result.fill_release;
          end
        end
        access_step(expected_state, lane, window);
      end

      // UNIT INPUTS AND EXPECTATIONS
      if (!have_release) fill_release = {$urandom, $urandom, $urandom, $urandom};
      split = {$urandom, $urandom, $urandom, $urandom};
      window.release_pair.sum = NOTIONAL_SUM_WIDTH'(split);
      window.release_pair.carry = NOTIONAL_SUM_WIDTH'(fill_release - split);
      if (order.present) begin
        window.order_reservation = order_result.reservation;
        window.refill = order_result.refill;
        window.accept = order_result.accept;
        window.check_flags = order_result.well_formed && !order_result.ot_reason;
        window.flags = order_result.flags;
        window.check_order_figures = order_result.well_formed;
        window.order_figures = order_result.figures;
        count_orders++;
        if (order_result.accept) count_accepts++;
        for (int index = 0; index < 7; index++)
        if (window.check_flags && order_result.flags[index]) count_flags[index]++;
        if (window.same_entry) count_same_entry++;
      end else begin
        window.order_reservation = RESERVATION_WIDTH'(random_bits());
        window.refill = (TOKEN_WIDTH + 1)'({$urandom, $urandom});
      end
      if (lane.kind == EVENT_REPORT && report_result.hit) begin
        window.check_report_figures = 1'b1;
        window.report_figures = report_result.figures;
        count_reports_hit++;
        if (report_result.saturated) count_saturated++;
      end

      if (debug_windows)
        $display(
            "MODEL window %0d (%s): order %0d type %0d acct %0d instr %0d id %0d q %0d ph %0d | lane %0d type %0d req %0d acct %0d instr %0d id %0d q %0d ph %0d | accept %0b flags %b same %0b credit %0d",
            next_window,
            label,
            order.present,
            order.order_type,
            order.account,
            order.instrument,
            order.id,
            order.quantity,
            order.phase,
            lane.kind,
            lane.report_type,
            lane.request,
            lane.account,
            lane.instrument,
            lane.id,
            lane.quantity,
            lane.phase,
            window.accept,
            window.flags,
            window.same_entry,
            order.present ? credit_used(
                expected_state, 16'(order.account)
            ) : 0
        );
      windows[next_window] = window;
      next_window++;
      window_tod = window_tod + 64'(2 * PHASES);
      bucket_time_after_2 = bucket_time_after_1;
      foreach (bucket_time_after_1[account])
        bucket_time_after_1[account] = expected_state.accounts[account].bucket_time;
    endtask

    function int unsigned lane_phase(lane_intent_t lane);
      return lane.kind == EVENT_REPORT ? lane.phase : 3;
    endfunction

    function bit window_check_bucket(order_intent_t order);
      return order.present && !order.framing_error && !order.bad_field;
    endfunction

    // INTENT BUILDERS
    function order_intent_t no_order();
      order_intent_t intent = '{default: 0};
      return intent;
    endfunction

    function order_intent_t make_order(logic [7:0] order_type, int unsigned account,
                                       int unsigned instrument, bit sell, logic [63:0] id,
                                       logic signed [PRICE_WIDTH-1:0] price, logic [31:0] quantity,
                                       int unsigned phase = 0, int unsigned session = 0);
      order_intent_t intent = '{default: 0};
      intent.present = 1'b1;
      intent.order_type = order_type;
      intent.account = account;
      intent.instrument = instrument;
      intent.sell = sell;
      intent.id = id;
      intent.price = price;
      intent.quantity = quantity;
      intent.phase = phase;
      intent.session = session;
      return intent;
    endfunction

    function lane_intent_t no_event();
      lane_intent_t intent = '{kind: EVENT_NONE, default: 0};
      intent.kind = EVENT_NONE;
      return intent;
    endfunction

    function lane_intent_t make_report(
        logic [7:0] report_type, logic [7:0] request, int unsigned account, int unsigned instrument,
        logic [63:0] id, logic signed [PRICE_WIDTH-1:0] price, logic [31:0] quantity,
        int unsigned phase = 0, int unsigned session = 0);
      lane_intent_t intent = '{kind: EVENT_NONE, default: 0};
      intent.kind = EVENT_REPORT;
      intent.report_type = report_type;
      intent.request = request;
      intent.account = account;
      intent.instrument = instrument;
      intent.id = id;
      intent.price = price;
      intent.quantity = quantity;
      intent.phase = phase;
      intent.session = session;
      return intent;
    endfunction

    function lane_intent_t make_access(table_e table_id, int unsigned row, int unsigned way,
                                       bit write, logic [TABLE_DATA_WORDS*32-1:0] image = '0);
      lane_intent_t intent = '{kind: EVENT_NONE, default: 0};
      intent.kind = EVENT_ACCESS;
      intent.access.table_id = table_id;
      intent.access.row = 24'(row);
      intent.access.way = WAY_WIDTH'(way);
      intent.access.write = write;
      intent.image = image;
      return intent;
    endfunction

    task add_idle(int unsigned count);
      repeat (count) add_window(no_order(), no_event(), "idle");
    endtask

    // CONFIGURATION FOR THE RUN
    function void configure();
      for (int unsigned account = 0; account < ACCOUNTS; account++) begin
        account_row_t row = '0;
        row.valid = 1'b1;
        row.account_class = 3'(account % 4);
        row.max_quantity = 32'hffff_ffff;
        row.max_notional = 64'hffff_ffff_ffff_ffff;
        row.credit_limit = account < MODEL_ACCOUNTS ? 96'd10_000_000 : 96'd5_000;
        row.long_limit = account < MODEL_ACCOUNTS ? 48'd120 : 48'd40;
        row.short_limit = account < MODEL_ACCOUNTS ? 48'd120 : 48'd40;
        row.rate = 32'h1000_0000;  // a token every 16 ns
        row.burst = 16'd4;
        account_rows[account] = row;
      end
      // account 5 has no credit limit, so 96-bit sums reach the top
      account_rows[5].credit_limit = {NOTIONAL_WIDTH{1'b1}};
      account_rows[5].long_limit = 48'h7fff_ffff_ffff;
      account_rows[5].short_limit = 48'h7fff_ffff_ffff;
      account_rows[5].burst = 16'hffff;
      account_rows[5].rate = 32'hffff_ffff;
      account_rows[18] = account_rows[5];
      account_rows[20].rate = 32'h2000_0000;
      account_rows[20].burst = 16'd1;
      // instrument 3 is short-sell restricted for classes 1 and 3, instrument 9 is the largest
      // contract
      instrument_rows[3] = instrument_row_of(3);
      instrument_rows[3].short_sell_restricted = 8'b0000_1010;
      instrument_rows[9] = instrument_row_of(9);
      instrument_rows[9].multiplier = 24'hff_ffff;
    endfunction

    // DIRECTED CASES
    logic [63:0] case_id = 64'd1000;

    function logic [63:0] fresh_id();
      return case_id++;
    endfunction

    task order_alone(order_intent_t order, string label);
      add_window(order, no_event(), label);
    endtask

    task report_alone(lane_intent_t lane, string label);
      add_window(no_order(), lane, label);
    endtask

    function order_intent_t buy(
        int unsigned account, int unsigned instrument, logic [63:0] id, logic [31:0] quantity,
        logic signed [PRICE_WIDTH-1:0] price = 40'sd100, int unsigned phase = 0);
      return make_order(ORDER_NEW, account, instrument, 1'b0, id, price, quantity, phase);
    endfunction

    function order_intent_t sell_order(
        int unsigned account, int unsigned instrument, logic [63:0] id, logic [31:0] quantity,
        logic signed [PRICE_WIDTH-1:0] price = 40'sd100, int unsigned phase = 0);
      return make_order(ORDER_NEW, account, instrument, 1'b1, id, price, quantity, phase);
    endfunction

    function lane_intent_t fill(int unsigned account, int unsigned instrument, logic [63:0] id,
                                logic [31:0] quantity,
                                logic signed [PRICE_WIDTH-1:0] price = 40'sd100,
                                int unsigned phase = 0, logic [7:0] request = ORDER_NEW);
      return make_report(REPORT_PARTIAL_FILL, request, account, instrument, id, price, quantity,
                         phase);
    endfunction

    // Instrument 5 has a multiplier of 1, so a quantity q at 100 is a notional of 100 q.
    task directed_cases();
      logic [63:0] ids[8];
      order_intent_t order;
      lane_intent_t lane;
      logic [TABLE_DATA_WORDS*32-1:0] image;
      account_state_t account_image;
      position_entry_t position_image;

      // TWO ENTRIES OF ONE ACCOUNT IN ONE ROUND
      // The report names K and the order another entry of the same account. An account read
      // after idle windows shows what was written.
      // Accounts 40, 41, 44 and 45 keep these positions out of the sets used further down.
      for (int unsigned variant = 0; variant < 4; variant++) begin
        int unsigned account = variant < 2 ? 40 + variant : 42 + variant;
        ids[0] = fresh_id();
        order_alone(buy(account, 5, ids[0], 32'd10), "two entries, K");
        add_idle(2);
        case (variant)
          0: lane = make_report(REPORT_ACK, ORDER_NEW, account, 5, ids[0], 40'sd0, 32'd0, 0);
          1: lane = fill(account, 5, ids[0], 32'd3, 40'sd100, 0);
          2: lane = fill(account, 5, ids[0], 32'd3, 40'sd100, 2);
          default: lane = make_report(REPORT_ACK, ORDER_NEW, account, 5, ids[0], 40'sd0, 32'd0, 3);
        endcase
        add_window(buy(account, variant < 2 ? 5 : 17, fresh_id(), 32'd1, 40'sd100, 1), lane,
                   $sformatf("two entries of one account, variant %0d", variant));
        add_idle(6);
        report_alone(make_access(TABLE_ACCOUNT_STATE, account, 0, 1'b0),
                     "two entries, account read");
      end

      // FILL THEN REPLACE OF ONE ORDER IN ONE ROUND
      // Account 6: 6 of 10 filled, then a replace to 30 fits both limits. Account 7: a replace to 45
      // breaks the long limit (6 + 4 + 41) and the credit limit (1,000 + 4,100).
      ids[0] = fresh_id();
      ids[1] = fresh_id();
      order_alone(buy(6, 5, ids[0], 32'd10), "fill then replace, new");
      order_alone(buy(7, 5, ids[1], 32'd10), "fill then replace, new");
      add_idle(2);
      add_window(make_order(ORDER_REPLACE, 6, 5, 1'b0, ids[0], 40'sd100, 32'd30, 1), fill(
                 6, 5, ids[0], 32'd6, 40'sd100, 0), "fill then replace");
      add_window(make_order(ORDER_REPLACE, 7, 5, 1'b0, ids[1], 40'sd100, 32'd45, 2), fill(
                 7, 5, ids[1], 32'd6, 40'sd100, 2), "fill and replace in one cycle");
      add_window(make_order(ORDER_REPLACE, 6, 5, 1'b0, ids[0], 40'sd100, 32'd20, 0), fill(
                 6, 5, ids[0], 32'd4, 40'sd90, 1, ORDER_REPLACE), "replace pending, fill");

      // REPLACE THEN FILL OF ONE ORDER IN ONE ROUND
      ids[2] = fresh_id();
      ids[3] = fresh_id();
      order_alone(buy(8, 5, ids[2], 32'd10), "replace then fill, new");
      order_alone(buy(9, 5, ids[3], 32'd10), "replace then fill, new");
      add_idle(1);
      add_window(make_order(ORDER_REPLACE, 8, 5, 1'b0, ids[2], 40'sd100, 32'd20, 0), fill(
                 8, 5, ids[2], 32'd6, 40'sd100, 2), "accepted replace then fill");
      add_window(make_order(ORDER_REPLACE, 9, 5, 1'b0, ids[3], 40'sd100, 32'd60, 1), fill(
                 9, 5, ids[3], 32'd6, 40'sd100, 3), "rejected replace then fill");
      add_window(make_order(ORDER_CANCEL, 8, 5, 1'b0, ids[2], 40'sd0, 32'd0, 0), make_report(
                 REPORT_CANCEL_ACK, ORDER_CANCEL, 8, 5, ids[2], 40'sd0, 32'd0, 1),
                 "cancel then cancel ack");

      // A NEW ORDER AND A FILL OF IT IN ONE ROUND
      ids[4] = fresh_id();
      ids[5] = fresh_id();
      add_window(buy(10, 5, ids[4], 32'd10, 40'sd100, 0), fill(10, 5, ids[4], 32'd3, 40'sd100, 1),
                 "new then its fill");
      order = buy(10, 5, ids[5], 32'd10, 40'sd100, 0);
      order.other_reject = 1'b1;
      add_window(order, fill(10, 5, ids[5], 32'd3, 40'sd100, 2), "rejected new then its fill");

      // A WAY OF A FULL POSITION SET FREED IN THE ROUND
      // Instruments 17, 34, 51, 68 and 85 fold to 0, so their positions of one account share a set.
      // Accounts 36, 24 and 25 have sets that no other directed position uses.
      foreach (ids[index]) ids[index] = fresh_id();
      for (int unsigned index = 0; index < 4; index++) begin
        order_alone(buy(36, 17 * (index + 1), ids[index], 32'd1), "position set, new");
        order_alone(buy(24, 17 * (index + 1), ids[4+index], 32'd1), "position set, new");
      end
      order_alone(make_order(ORDER_CANCEL, 36, 17, 1'b0, ids[0], 40'sd0, 32'd0), "cancel");
      order_alone(make_order(ORDER_CANCEL, 24, 17, 1'b0, ids[4], 40'sd0, 32'd0), "cancel");
      add_idle(1);
      add_window(buy(36, 85, fresh_id(), 32'd1, 40'sd100, 1), make_report(
                 REPORT_CANCEL_ACK, ORDER_CANCEL, 36, 17, ids[0], 40'sd0, 32'd0, 0),
                 "cancel ack frees a way, then a new order takes it");
      order_alone(buy(36, 17, fresh_id(), 32'd1, 40'sd100, 0), "the set is full again");
      add_window(buy(24, 85, fresh_id(), 32'd1, 40'sd100, 0), make_report(
                 REPORT_CANCEL_ACK, ORDER_CANCEL, 24, 17, ids[4], 40'sd0, 32'd0, 1),
                 "new order before the cancel ack finds the set full");
      order_alone(buy(24, 85, fresh_id(), 32'd1, 40'sd100, 0), "the way is free now");

      // THE LAST FREE WAY, ADJACENT WINDOWS
      for (int unsigned index = 0; index < 3; index++)
        order_alone(buy(25, 17 * (index + 1), fresh_id(), 32'd1), "last way, new");
      order_alone(buy(25, 68, fresh_id(), 32'd1, 40'sd100, 3), "last way taken at phase 3");
      order_alone(buy(25, 85, fresh_id(), 32'd1, 40'sd100, 0), "next window finds the set full");

      // A REJECTED ORDER BESIDE A FULL FILL
      // 1,100 executed, a buy of 40 at 100 breaks both limits, a buy of 30 at 130 then fills the
      // credit limit exactly, and one more at 1 breaks it.
      ids[0] = fresh_id();
      order_alone(buy(14, 5, ids[0], 32'd10), "fill beside a rejected order, new");
      add_idle(1);
      add_window(buy(14, 5, fresh_id(), 32'd40, 40'sd100, 2), make_report(
                 REPORT_FULL_FILL, ORDER_NEW, 14, 5, ids[0], 40'sd110, 32'd10, 0),
                 "full fill and a rejected buy");
      order_alone(buy(14, 5, fresh_id(), 32'd30, 40'sd130, 1), "credit limit reached exactly");
      order_alone(buy(14, 5, fresh_id(), 32'd1, 40'sd1, 2), "one past the credit limit");

      // FULL FILL DURING A PENDING REPLACE
      ids[0] = fresh_id();
      order_alone(buy(15, 5, ids[0], 32'd10), "pending replace, new");
      order_alone(make_order(ORDER_REPLACE, 15, 5, 1'b0, ids[0], 40'sd100, 32'd12), "replace up");
      add_window(buy(15, 5, fresh_id(), 32'd1, 40'sd100, 2), fill(
                 15, 5, ids[0], 32'd10, 40'sd100, 1, ORDER_REPLACE), "fill of the live terms");
      order_alone(make_order(ORDER_REPLACE, 15, 5, 1'b0, ids[0], 40'sd100, 32'd5),
                  "second replace refused");
      report_alone(make_report(REPORT_ACK, ORDER_REPLACE, 15, 5, ids[0], 40'sd100, 32'd2),
                   "ack with 2 live");
      order_alone(buy(15, 5, fresh_id(), 32'd28, 40'sd100), "room freed by the ack");
      report_alone(fill(15, 5, ids[0], 32'd2), "last fill closes");
      ids[1] = fresh_id();
      order_alone(buy(15, 5, ids[1], 32'd5, 40'sd50), "replace down, new");
      order_alone(make_order(ORDER_REPLACE, 15, 5, 1'b0, ids[1], 40'sd50, 32'd2), "replace down");
      add_window(make_order(ORDER_CANCEL, 15, 5, 1'b0, ids[1], 40'sd0, 32'd0, 3), fill(
                 15, 5, ids[1], 32'd4, 40'sd20, 0, ORDER_REPLACE), "fill under a replace down");
      report_alone(make_report(REPORT_REJECT, ORDER_REPLACE, 15, 5, ids[1], 40'sd50, 32'd0),
                   "reject with 0 live closes");

      // SHORT-SELL RESTRICTED
      // Account 17 is class 1, restricted on instrument 3.
      ids[0] = fresh_id();
      ids[1] = fresh_id();
      order_alone(buy(17, 3, ids[0], 32'd5), "restricted, long position");
      report_alone(make_report(REPORT_FULL_FILL, ORDER_NEW, 17, 3, ids[0], 40'sd100, 32'd5),
                   "restricted, filled");
      order_alone(sell_order(17, 3, ids[1], 32'd5), "long sale");
      order_alone(sell_order(17, 3, fresh_id(), 32'd1), "sale made short by the one before");
      order_alone(make_order(ORDER_REPLACE, 17, 3, 1'b1, ids[1], 40'sd100, 32'd6),
                  "replace that makes it short");
      order_alone(make_order(ORDER_REPLACE, 17, 3, 1'b1, ids[1], 40'sd100, 32'd4),
                  "replace down is not checked");
      add_window(sell_order(17, 3, fresh_id(), 32'd1, 40'sd100, 1), make_report(
                 REPORT_REJECT, ORDER_REPLACE, 17, 3, ids[1], 40'sd100, 32'd4, 0),
                 "reject of the replace frees one");

      // SHORT LIMIT
      // Account 16 may be 40 short: 30, then 11 breaks the limit and 10 meets it exactly.
      order_alone(sell_order(16, 5, fresh_id(), 32'd30), "short 30");
      order_alone(sell_order(16, 5, fresh_id(), 32'd11, 40'sd100, 2), "short 41");
      order_alone(sell_order(16, 5, fresh_id(), 32'd10, 40'sd100, 1), "short 40");

      // 96-BIT SUMS
      // Account 18 has no limits, and instrument 9 the largest multiplier. Three orders of 2^94
      // each fit, the fourth overflows, and fills at the top price saturate executed notional.
      foreach (ids[index]) ids[index] = fresh_id();
      for (int unsigned index = 0; index < 4; index++)
        order_alone(buy(18, 9, ids[index], 32'h8000_0000, 40'sh7f_ffff_ffff), "96-bit sums, new");
      report_alone(make_report(
                   REPORT_FULL_FILL, ORDER_NEW, 18, 9, ids[0], 40'sh7f_ffff_ffff, 32'hffff_ffff),
                   "overfill at the top price");
      report_alone(make_report(
                   REPORT_FULL_FILL, ORDER_NEW, 18, 9, ids[1], -40'sh7f_ffff_ffff, 32'hffff_ffff),
                   "second overfill");
      report_alone(make_report(
                   REPORT_FULL_FILL, ORDER_NEW, 18, 9, ids[2], 40'sh7f_ffff_ffff, 32'hffff_ffff),
                   "third overfill saturates");
      order_alone(sell_order(18, 9, fresh_id(), 32'd1, 40'sd1), "credit at the top");
      report_alone(make_report(REPORT_PARTIAL_FILL, ORDER_NEW, 18, 9, ids[3], 40'sd1, 32'd1),
                   "fill on a saturated account");

      // ACCOUNT BUCKET
      // Account 19 holds 4 tokens and gains half a token per window. Account 20 gains one token
      // every 8 ns with a burst of 1.
      for (int unsigned index = 0; index < 7; index++)
        order_alone(buy(19, 5, fresh_id(), 32'd1, 40'sd1, index % 4), "bucket drains");
      order = buy(19, 5, fresh_id(), 32'd1, 40'sd1);
      order.own_tod = 1'b1;
      order.tod = 64'd10;
      order_alone(order, "time steps back");
      order = buy(19, 5, fresh_id(), 32'd1, 40'sd1);
      order.own_tod = 1'b1;
      order.tod = window_tod + 64'd1_000_000;
      order_alone(order, "long gap refills to the burst");
      order = make_order(ORDER_CANCEL, 19, 5, 1'b0, fresh_id(), 40'sd0, 32'd0);
      order_alone(order, "cancel refills but takes nothing");
      begin
        logic [63:0] tods[6] = '{
            64'hffff_ffff_ffff_fff0,
            64'hffff_ffff_ffff_fff8,
            64'd0,
            64'd7,
            64'd8,
            64'd16
        };
        foreach (tods[index]) begin
          order = buy(20, 5, fresh_id(), 32'd1, 40'sd1);
          order.own_tod = 1'b1;
          order.tod = tods[index];
          order_alone(order, "one token, across the time-of-day wrap");
        end
      end

      // STATE ACCESSES
      // Reads anywhere, writes only with the windows around them idle.
      report_alone(make_access(TABLE_POSITION, position_set(16'd11, 16'd17), 0, 1'b0),
                   "read a position way");
      report_alone(make_access(TABLE_ACCOUNT_STATE, 15, 0, 1'b0), "read an account row");
      add_window(buy(21, 5, fresh_id(), 32'd2, 40'sd100, 3), make_access(
                 TABLE_ACCOUNT_STATE, 21, 0, 1'b0), "read beside an order at phase 3");
      add_window(buy(21, 5, fresh_id(), 32'd2, 40'sd100, 2), make_access(
                 TABLE_ACCOUNT_STATE, 21, 0, 1'b0), "read after an order");
      add_idle(6);
      account_image = '0;
      account_image.executed_notional = 96'd1234;
      account_image.bucket_level = 48'h1_0000_0000;
      account_image.bucket_time = window_tod;
      image = '0;
      image[ACCOUNT_STATE_WIDTH-1:0] = account_image;
      report_alone(make_access(TABLE_ACCOUNT_STATE, 22, 0, 1'b1, image), "write an account row");
      add_idle(6);
      position_image = '0;
      position_image.valid = 1'b1;
      position_image.account = 16'd22;
      position_image.instrument = 16'd5;
      position_image.net = 48'sd7;
      image = '0;
      image[POSITION_ENTRY_WIDTH-1:0] = position_image;
      report_alone(make_access(TABLE_POSITION, position_set(16'd22, 16'd5), 0, 1'b1, image),
                   "write a position row");
      add_idle(6);
      order_alone(buy(22, 5, fresh_id(), 32'd33, 40'sd100), "order on the written rows");
      order_alone(buy(22, 5, fresh_id(), 32'd1, 40'sd100), "one past the long limit");
      report_alone(make_access(TABLE_POSITION, position_set(16'd22, 16'd5), 0, 1'b0),
                   "read the written position");
      report_alone(make_access(TABLE_ACCOUNT_STATE, 22, 0, 1'b0), "read the written account");

      // MALFORMED EVENTS BESIDE GOOD ONES
      ids[0] = fresh_id();
      order_alone(buy(23, 5, ids[0], 32'd10), "malformed, new");
      order = buy(23, 5, fresh_id(), 32'd10, 40'sd100, 1);
      order.framing_error = 1'b1;
      add_window(order, fill(23, 5, ids[0], 32'd2, 40'sd100, 0), "framing error beside a fill");
      order = buy(23, 5, fresh_id(), 32'd10, 40'sd100, 0);
      order.bad_field = 1'b1;
      lane = fill(23, 5, ids[0], 32'd2, 40'sd100, 1);
      lane.bad_field = 1'b1;
      add_window(order, lane, "bad fields in both lanes");
      lane = make_report(REPORT_ACK, ORDER_NEW, 23, 5, ids[0], 40'sd0, 32'd0, 0);
      lane.kind = EVENT_VISIT;
      add_window(buy(23, 5, fresh_id(), 32'd1, 40'sd100, 0), lane, "walker visit beside an order");
      add_idle(8);
    endtask

    // RANDOM CASES
    // Accounts 0 to 5 and two sessions of ten ids keep keys colliding. Replaces, cancels and
    // reports mostly name open orders. The instruments spread the positions of accounts 0 to 5
    // so that only sets 0 and 1 can hold five keys.
    localparam int unsigned RANDOM_IDS = 10;
    localparam int unsigned RANDOM_INSTRUMENTS[8] = '{3, 4, 8, 9, 12, 17, 34, 51};

    function bit open_order(output bit [ORDER_KEY_WIDTH-1:0] key);
      bit [ORDER_KEY_WIDTH-1:0] keys[$];
      foreach (expected_state.orders[index])
      if (expected_state.orders[index].account < MODEL_ACCOUNTS) keys.push_back(index);
      if (keys.size() == 0) return 1'b0;
      key = keys[$urandom_range(keys.size()-1)];
      return 1'b1;
    endfunction

    function logic signed [PRICE_WIDTH-1:0] random_price(int unsigned account,
                                                         int unsigned instrument);
      if (account == 5 && instrument == 9 && $urandom_range(3) == 0)
        return PRICE_WIDTH'({$urandom, $urandom}) >>> 1;
      return PRICE_WIDTH'($urandom_range(200, 1));
    endfunction

    function logic [31:0] random_quantity(int unsigned account);
      if (account == 5 && $urandom_range(7) == 0) return $urandom;
      return 32'($urandom_range(12, 1));
    endfunction

    function order_intent_t random_order();
      order_intent_t order;
      bit [ORDER_KEY_WIDTH-1:0] key;
      int unsigned draw = $urandom_range(99);
      order = make_order(
          ORDER_NEW,
          $urandom_range(
              MODEL_ACCOUNTS - 1
          ),
          RANDOM_INSTRUMENTS[$urandom_range(
              7
          )],
          1'($urandom),
          64'($urandom_range(
              RANDOM_IDS, 1
          )),
          40'sd0,
          32'd0,
          $urandom_range(
              3
          ),
          $urandom_range(
              1)
      );
      if (draw >= 50 && open_order(key) && $urandom_range(9) != 0) begin
        model_order_t entry = expected_state.orders[key];
        order.session = int'(key[ORDER_KEY_WIDTH-1:COID_WIDTH]);
        order.id = key[COID_WIDTH-1:0];
        order.account = entry.account;
        order.instrument = entry.instrument;
        order.sell = entry.sell;
      end
      if (draw >= 75) order.order_type = ORDER_CANCEL;
      else if (draw >= 50) order.order_type = ORDER_REPLACE;
      order.price = random_price(order.account, order.instrument);
      order.quantity = random_quantity(order.account);
      if ($urandom_range(99) < 5) order.other_reject = 1'b1;
      if ($urandom_range(99) < 2) order.framing_error = 1'b1;
      else if ($urandom_range(99) < 2) order.bad_field = 1'b1;
      return order;
    endfunction

    function lane_intent_t random_report();
      lane_intent_t lane;
      bit [ORDER_KEY_WIDTH-1:0] key;
      model_order_t entry;
      bit open;
      int unsigned draw;
      logic [7:0] request;

      lane = make_report(
          REPORT_PARTIAL_FILL,
          ORDER_NEW,
          $urandom_range(
              MODEL_ACCOUNTS - 1
          ),
          RANDOM_INSTRUMENTS[$urandom_range(
              7
          )],
          64'($urandom_range(
              RANDOM_IDS, 1
          )),
          40'sd0,
          32'd0,
          $urandom_range(
              3
          ),
          $urandom_range(
              1)
      );
      open = $urandom_range(9) != 0 && open_order(key);
      entry = '{default: 0};
      if (open) begin
        entry = expected_state.orders[key];
        lane.session = int'(key[ORDER_KEY_WIDTH-1:COID_WIDTH]);
        lane.id = key[COID_WIDTH-1:0];
        lane.account = entry.account;
        lane.instrument = entry.instrument;
      end
      request = entry.replace_pending ? ORDER_REPLACE : entry.cancel_pending ? ORDER_CANCEL :
          ORDER_NEW;
      draw = $urandom_range(99);
      lane.request = request;
      lane.price = random_price(lane.account, lane.instrument);
      if (draw < 30) begin
        lane.quantity = 32'($urandom_range(int'(entry.live_leaves) + 2, 1));
      end else if (draw < 45) begin
        lane.report_type = REPORT_FULL_FILL;
        lane.quantity = 32'(entry.live_leaves);
      end else if (draw < 60) begin
        lane.report_type = REPORT_ACK;
        lane.quantity = 32'(request == ORDER_REPLACE ? entry.requested_leaves : entry.live_leaves);
        if ($urandom_range(3) == 0) lane.quantity = 32'($urandom_range(12));
      end else if (draw < 72) begin
        lane.report_type = REPORT_CANCEL_ACK;
      end else if (draw < 84) begin
        lane.report_type = REPORT_REJECT;
        lane.quantity = 32'(entry.live_leaves);
      end else if (draw < 92) begin
        lane.report_type = REPORT_UNSOLICITED;
      end else if (draw < 95) begin
        lane.report_type = 8'($urandom_range(5));
        lane.request = 8'($urandom_range(2));
        if ($urandom_range(1) == 0) lane.framing_error = 1'b1;
        else lane.bad_field = 1'b1;
      end else if (draw < 97) begin
        lane.kind = EVENT_VISIT;
      end else begin
        lane = make_access(
            $urandom_range(
                1
            ) ? TABLE_POSITION : TABLE_ACCOUNT_STATE,
            0,
            $urandom_range(
                WAYS - 1
            ),
            1'b0
        );
        lane.access.row = lane.access.table_id == TABLE_POSITION ?
            24'($urandom_range(POSITION_SETS - 1)) : 24'($urandom_range(MODEL_ACCOUNTS - 1));
      end
      return lane;
    endfunction

    task random_cases(int unsigned count);
      for (int unsigned index = 0; index < count; index++) begin
        order_intent_t order;
        lane_intent_t  lane;
        order = $urandom_range(99) < 85 ? random_order() : no_order();
        lane  = $urandom_range(99) < 80 ? random_report() : no_event();
        // Now and then the limits of one account move, as a commit would. The credit limit is
        // put just above what the account uses, and lifted again a little later, because
        // executed notional never shrinks.
        if ($urandom_range(99) == 0) begin
          int unsigned account = $urandom_range(4);
          account_rows[account].credit_limit = 96'(credit_used(expected_state, 16'(account))) +
              96'($urandom_range(3_000));
          account_rows[account].long_limit = 48'($urandom_range(200, 40));
          account_rows[account].short_limit = 48'($urandom_range(200, 40));
          account_rows[account].burst = 16'($urandom_range(6, 1));
        end
        if ($urandom_range(39) == 0) account_rows[$urandom_range(4)].credit_limit = 96'd10_000_000;
        add_window(order, lane, "random");
      end
    endtask
  endclass

  exposure_scenario scenario;

  // DRIVER
  function automatic window_t window_at(longint index);
    window_t idle = '{default: 0};
    if (index >= 0 && scenario.windows.exists(int'(index))) return scenario.windows[int'(index)];
    return idle;
  endfunction

  // With +HOLD_INPUTS the inputs hold their values outside the valid cycles, as the gate's
  // flops do, instead of carrying noise.
  bit hold_inputs;

  task automatic drive(longint index);
    longint round = index / PHASES;
    int unsigned phase = int'(index % PHASES);
    window_t at_l2;  // the window whose L2 to L4 cycles these are
    window_t w2 = window_at(round - 2);
    window_t w3 = window_at(round - 3);
    window_t w4 = window_at(round - 4);
    logic [TABLE_DATA_WORDS*32-1:0] write_row;

    ingress_all_order_w2 <= w2.order;
    ingress_all_order_w3 <= w3.order;
    ingress_all_order_w4 <= w4.order;
    ingress_all_report_w2 <= w2.report;
    ingress_all_report_w3 <= w3.report;
    ingress_all_report_w4 <= w4.report;
    tables_all_order_instrument_w2 <= w2.instrument_row;
    tables_all_order_account_w2 <= w2.account_row;
    mul_all_report_products_w4 <= w4.products;

    at_l2 = phase == 0 ? window_at(round - 5) : w4;
    if (phase == 1 && !hold_inputs) begin
      otable_expo_order_reservation_l2 <= RESERVATION_WIDTH'(noise());
      otable_expo_report_reject_l2 <= RESERVATION_WIDTH'(noise());
      otable_expo_report_accept_l2 <= RESERVATION_WIDTH'(noise());
      otable_expo_same_entry_l2 <= 1'($urandom);
      otable_expo_release_l2 <= RELEASE_WIDTH'(noise());
    end else begin
      otable_expo_order_reservation_l2 <= at_l2.order_reservation;
      otable_expo_report_reject_l2 <= at_l2.report_reject;
      otable_expo_report_accept_l2 <= at_l2.report_accept;
      otable_expo_same_entry_l2 <= at_l2.same_entry;
      otable_expo_release_l2 <= at_l2.release_pair;
    end
    kill_expo_refill_l1 <= at_l2.refill;
    eval_expo_accept_l4 <= phase == 0 || hold_inputs ? window_at(round - 5).accept : 1'($urandom);

    write_row = (TABLE_DATA_WORDS * 32)'(noise());
    for (int back = 2; back <= 5; back++)
      if (window_at(round - back).writes) write_row = window_at(round - back).write_row;
    regs_state_write_row_q <= write_row;

    regs_all_init_active_q <= index >= INIT_START && index < INIT_START + INIT_ROWS;
    regs_all_init_row_q <= INIT_ROW_WIDTH'(index - INIT_START);
  endtask

  // CHECKER
  function automatic string figures_text(audit_figures_t figures);
    return $sformatf(
        "position %0d -> %0d credit %0d -> %0d",
        longint'($signed(
            figures.position_before
        )),
        longint'($signed(
            figures.position_after
        )),
        figures.credit_before,
        figures.credit_after
    );
  endfunction

  task automatic sample (longint index);
    longint round = index / PHASES;
    int unsigned phase = int'(index % PHASES);
    window_t flags_window;
    window_t figures_window;
    window_t bucket_window;
    longint figures_index;
    bit read_due;

    // loop flags at L3
    if (phase == 3) begin
      flags_window = window_at(round - 4);
      if (flags_window.check_flags)
        check(expo_eval_flags_l3 === flags_window.flags, $sformatf(
              "window %0d (%s): flags %b, expected %b",
              round - 4,
              flags_window.label,
              expo_eval_flags_l3,
              flags_window.flags
              ));
    end

    // audit figures from L5 to L4 of the next round
    figures_index  = phase == 0 ? round - 6 : round - 5;
    figures_window = window_at(figures_index);
    if (figures_window.check_order_figures)
      check(expo_audit_order_figures_l5 === figures_window.order_figures, $sformatf(
            "window %0d (%s) phase %0d: order figures %s, expected %s",
            figures_index,
            figures_window.label,
            phase,
            figures_text(
                expo_audit_order_figures_l5
            ),
            figures_text(
                figures_window.order_figures
            )
            ));
    if (figures_window.check_report_figures)
      check(expo_audit_report_figures_l5 === figures_window.report_figures, $sformatf(
            "window %0d (%s) phase %0d: report figures %s, expected %s",
            figures_index,
            figures_window.label,
            phase,
            figures_text(
                expo_audit_report_figures_l5
            ),
            figures_text(
                figures_window.report_figures
            )
            ));

    // register reads at L5
    read_due = phase == 1 && window_at(round - 5).reads;
    if (expo_regs_read_valid_l5 !== read_due)
      check(1'b0, $sformatf("read valid %b, expected %b", expo_regs_read_valid_l5, read_due));
    if (read_due) begin
      window_t read_window = window_at(round - 5);
      if (read_window.read_valid_bit_only)
        check(expo_regs_read_row_l5[0] === 1'b0, $sformatf(
              "window %0d: read of a freed position row has valid set", round - 5));
      else
        check(expo_regs_read_row_l5 === read_window.read_row, $sformatf(
              "window %0d: read row %0h, expected %0h",
              round - 5,
              expo_regs_read_row_l5,
              read_window.read_row
              ));
    end

    // bucket time for the refill, phases 2 and 3 of W+3
    if (phase >= 2) begin
      bucket_window = window_at(round - 3);
      if (bucket_window.check_bucket_time)
        check(expo_kill_bucket_time_w3 === bucket_window.bucket_time, $sformatf(
              "window %0d (%s): bucket time %0d, expected %0d",
              round - 3,
              bucket_window.label,
              expo_kill_bucket_time_w3,
              bucket_window.bucket_time
              ));
    end
  endtask

  // RUN
  initial begin
    longint last_cycle;
    hold_inputs = $test$plusargs("HOLD_INPUTS");
    void'($value$plusargs("FAIL_PRINTS=%d", fail_prints));
    scenario = new();
    scenario.directed_cases();
    scenario.random_cases(RANDOM_WINDOWS);
    scenario.add_idle(8);
    last_cycle = longint'(scenario.next_window + 8) * PHASES;

    rst_n = 1'b0;
    cycle_index = -1;
    drive(0);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    cycle_index = 0;
    while (cycle_index < last_cycle) begin
      @(posedge clk);
      sample (cycle_index);
      cycle_index++;
      drive(cycle_index);
    end

    scenario.summary();
    $display("exposure: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "exposure unit test failed");
    $finish;
  end

endmodule
