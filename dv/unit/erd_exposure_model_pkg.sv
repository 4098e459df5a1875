package erd_exposure_model_pkg;
  import erd_pkg::*;

  // The model takes whole records and reads only the fields that the exposure rules use.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off DECLFILENAME */

  typedef logic [127:0] wide_t;

  localparam wide_t NOTIONAL_CEILING = wide_t'(1) << NOTIONAL_WIDTH;
  localparam wide_t NOTIONAL_SATURATED = NOTIONAL_CEILING - 1;
  localparam logic [TOKEN_WIDTH-1:0] ONE_TOKEN = TOKEN_WIDTH'(1) << TOKEN_FRACTION_WIDTH;
  localparam logic [TOKEN_WIDTH:0] REFILL_SATURATED = '1;
  localparam logic [TOD_WIDTH-1:0] BACKWARD_STEP = TOD_WIDTH'(1) << (TOD_WIDTH - 1);

  // SET INDEX
  // Bit i of the key goes to bit (i mod b) of the index.
  function automatic int fold_key(input logic [127:0] key, input int key_width,
                                  input int index_width);
    int index = 0;
    for (int bit_index = 0; bit_index < key_width; bit_index++) begin
      if (key[bit_index]) index ^= 1 << (bit_index % index_width);
    end
    return index;
  endfunction

  function automatic int open_set_of(input int session,
                                     input logic [COID_WIDTH-1:0] client_order_id);
    return fold_key({59'd0, 5'(session), client_order_id}, 5 + COID_WIDTH, $clog2(OPEN_SETS));
  endfunction

  function automatic int position_set_of(input int account, input int instrument);
    return fold_key({96'd0, 16'(account), 16'(instrument)}, 32, $clog2(POSITION_SETS));
  endfunction

  // ARITHMETIC
  function automatic wide_t magnitude(input logic signed [PRICE_WIDTH-1:0] price);
    longint value = longint'(price);
    longint size = value < 0 ? -value : value;
    return wide_t'(size);
  endfunction

  function automatic wide_t saturate_notional(input wide_t value);
    return value >= NOTIONAL_CEILING ? NOTIONAL_SATURATED : value;
  endfunction

  function automatic wide_t wide_max(input wide_t a, input wide_t b);
    return a > b ? a : b;
  endfunction

  // A position limit past the range of net counts as the range's end
  function automatic longint limit_in_range(input logic [POSITION_WIDTH-1:0] limit,
                                            input longint most);
    return longint'(limit) > most ? most : longint'(limit);
  endfunction

  // Worst case on one side, in 48-bit two's complement as the audit record carries it.
  function automatic logic signed [POSITION_WIDTH-1:0] worst_case(input position_entry_t position,
                                                                  input bit sell);
    longint net = longint'(position.net);
    longint value = sell ? longint'(position.open_sell) - net : net + longint'(position.open_buy);
    return POSITION_WIDTH'(value);
  endfunction

  // Reservation of an open-order entry: Q and R.
  function automatic wide_t reserved_quantity(input order_entry_t entry);
    if (!entry.valid) return '0;
    if (entry.replace_pending)
      return wide_max(wide_t'(entry.live.leaves), wide_t'(entry.requested.leaves));
    return wide_t'(entry.live.leaves);
  endfunction

  function automatic wide_t reserved_notional(input order_entry_t entry);
    if (!entry.valid) return '0;
    if (entry.replace_pending)
      return wide_max(wide_t'(entry.live.open_notional), wide_t'(entry.requested.open_notional));
    return wide_t'(entry.live.open_notional);
  endfunction

  // RESULTS
  typedef struct {
    reason_e reason;
    exposure_flags_t flags;  // every exposure flag, on the pre-state, for a loop-checked order
    order_flags_t order_flags;
    bit loop_checked;  // passed the static checks and reached the loop
    bit matched;  // a cancel or replace found its entry
    bit bucket_used;
    bit check_position;
    bit check_credit;
    bit sell;  // side of the checks and figures
    longint delta_quantity;
    wide_t delta_notional;
    wide_t order_notional;
    wide_t unit_notional;
    logic [TOKEN_WIDTH:0] refill;
    logic [TOKEN_WIDTH-1:0] level_refilled;
    logic [TOD_WIDTH-1:0] bucket_time_before;
    audit_figures_t figures;
    bit figures_exact;  // credit used before and after both fit 96 bits
    int position_set;
    int position_way;
    bit position_found;
    int order_set;
    int order_way;
    order_entry_t entry_before;
    order_entry_t entry_after;
    position_entry_t position_before;
    position_entry_t position_after;
    account_state_t account_before;
    account_state_t account_after;
  } order_result_t;

  typedef struct {
    bit malformed;
    bit hit;
    bit overfill;
    bit close;
    bit rewalk;
    bit sell;
    longint delta_quantity;
    wide_t delta_notional;
    wide_t executed_added;
    wide_t fill_release;  // f x U of the live terms
    audit_figures_t figures;
    bit figures_exact;
    int position_set;
    int position_way;
    int order_set;
    int order_way;
    order_entry_t entry_before;
    order_entry_t entry_after;
    position_entry_t position_before;
    position_entry_t position_after;
    account_state_t account_before;
    account_state_t account_after;
  } report_result_t;

  typedef struct {
    int session;
    logic [COID_WIDTH-1:0] client_order_id;
  } order_key_t;

  // A report on one entry, apart from the tables
  typedef struct packed {
    logic hit;
    logic fill;
    logic overfill;
    logic close;
    logic rewalk;
    order_entry_t after;
    wide_t executed_added;
    wide_t fill_release;  // f x U of the live terms
  } report_effect_t;

  function automatic bit same_key(input order_entry_t entry, input lane_t record);
    return entry.valid && int'(record.session) < SESSIONS &&
        entry.session == SESSION_INDEX_WIDTH'(record.session) &&
        entry.client_order_id == record.client_order_id;
  endfunction

  function automatic bit same_place(input order_entry_t entry, input lane_t record);
    return same_key(entry, record) && entry.account == record.account &&
        entry.instrument == record.instrument;
  endfunction

  function automatic order_result_t empty_order_result();
    order_result_t result;
    result.reason = REASON_NONE;
    result.flags = '0;
    result.order_flags = '0;
    result.loop_checked = 1'b0;
    result.matched = 1'b0;
    result.bucket_used = 1'b0;
    result.check_position = 1'b0;
    result.check_credit = 1'b0;
    result.sell = 1'b0;
    result.delta_quantity = 0;
    result.delta_notional = '0;
    result.order_notional = '0;
    result.unit_notional = '0;
    result.refill = '0;
    result.level_refilled = '0;
    result.bucket_time_before = '0;
    result.figures = '0;
    result.figures_exact = 1'b0;
    result.position_set = 0;
    result.position_way = -1;
    result.position_found = 1'b0;
    result.order_set = 0;
    result.order_way = -1;
    result.entry_before = '0;
    result.entry_after = '0;
    result.position_before = '0;
    result.position_after = '0;
    result.account_before = '0;
    result.account_after = '0;
    return result;
  endfunction

  function automatic report_result_t empty_report_result();
    report_result_t result;
    result.malformed = 1'b0;
    result.hit = 1'b0;
    result.overfill = 1'b0;
    result.close = 1'b0;
    result.rewalk = 1'b0;
    result.sell = 1'b0;
    result.delta_quantity = 0;
    result.delta_notional = '0;
    result.executed_added = '0;
    result.fill_release = '0;
    result.figures = '0;
    result.figures_exact = 1'b0;
    result.position_set = 0;
    result.position_way = -1;
    result.order_set = 0;
    result.order_way = -1;
    result.entry_before = '0;
    result.entry_after = '0;
    result.position_before = '0;
    result.position_after = '0;
    result.account_before = '0;
    result.account_after = '0;
    return result;
  endfunction

  // MODEL
  class erd_exposure_model;
    account_row_t accounts[ACCOUNTS];
    instrument_row_t instruments[INSTRUMENTS];
    order_entry_t orders[OPEN_SETS][WAYS];
    position_entry_t positions[POSITION_SETS][WAYS];
    account_state_t account_states[ACCOUNTS];

    function new();
      clear();
    endfunction

    // Empty tables, as init leaves them.
    function void clear();
      for (int account = 0; account < ACCOUNTS; account++) begin
        accounts[account] = '0;
        account_states[account] = '0;
      end
      for (int instrument = 0; instrument < INSTRUMENTS; instrument++) instruments[instrument] = '0;
      for (int set = 0; set < OPEN_SETS; set++)
      for (int way = 0; way < WAYS; way++) orders[set][way] = '0;
      for (int set = 0; set < POSITION_SETS; set++)
      for (int way = 0; way < WAYS; way++) positions[set][way] = '0;
    endfunction

    // LOOKUPS
    function int find_order(input int session, input logic [COID_WIDTH-1:0] client_order_id);
      int set = open_set_of(session, client_order_id);
      for (int way = 0; way < WAYS; way++) begin
        if (orders[set][way].valid && orders[set][way].session == SESSION_INDEX_WIDTH'(session) &&
            orders[set][way].client_order_id == client_order_id)
          return way;
      end
      return -1;
    endfunction

    function int free_order_way(input int set);
      for (int way = 0; way < WAYS; way++) if (!orders[set][way].valid) return way;
      return -1;
    endfunction

    function int find_position(input int account, input int instrument);
      int set = position_set_of(account, instrument);
      for (int way = 0; way < WAYS; way++) begin
        if (positions[set][way].valid &&
            positions[set][way].account == ACCOUNT_FIELD_WIDTH'(account) &&
            positions[set][way].instrument == INSTRUMENT_FIELD_WIDTH'(instrument))
          return way;
      end
      return -1;
    endfunction

    function int free_position_way(input int set);
      for (int way = 0; way < WAYS; way++) if (!positions[set][way].valid) return way;
      return -1;
    endfunction

    function position_entry_t position_of(input int account, input int instrument);
      int way = find_position(account, instrument);
      if (way < 0) return '0;
      return positions[position_set_of(account, instrument)][way];
    endfunction

    function wide_t credit_used(input account_state_t state);
      return wide_t'(state.open_notional) + wide_t'(state.executed_notional);
    endfunction

    function wide_t unit_notional_of(input logic signed [PRICE_WIDTH-1:0] price,
                                     input int instrument);
      return magnitude(price) * wide_t'(multiplier_of(instrument));
    endfunction

    function logic [MULTIPLIER_WIDTH-1:0] multiplier_of(input int instrument);
      return instrument < INSTRUMENTS ? instruments[instrument].multiplier : '0;
    endfunction

    function void live_keys(ref order_key_t keys[$]);
      keys.delete();
      for (int set = 0; set < OPEN_SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (orders[set][way].valid) begin
            order_key_t key;
            key.session = int'(orders[set][way].session);
            key.client_order_id = orders[set][way].client_order_id;
            keys.push_back(key);
          end
        end
      end
    endfunction

    function order_entry_t entry_of(input order_key_t key);
      int way = find_order(key.session, key.client_order_id);
      if (way < 0) return '0;
      return orders[open_set_of(key.session, key.client_order_id)][way];
    endfunction

    // Entry named by a record's session and client order id, or an empty one.
    function order_entry_t entry_named(input lane_t record);
      int way;
      if (int'(record.session) >= SESSIONS) return '0;
      way = find_order(int'(record.session), record.client_order_id);
      if (way < 0) return '0;
      return orders[open_set_of(int'(record.session), record.client_order_id)][way];
    endfunction

    // ENTRY EFFECTS
    // Entry after an accepted order. A new order builds its entry from nothing.
    function order_entry_t order_effect(input order_entry_t entry, input lane_t order);
      order_entry_t after = entry;
      wide_t unit_notional = unit_notional_of(order.price, int'(order.instrument));
      case (order.event_type)
        ORDER_NEW: begin
          after = '0;
          after.valid = 1'b1;
          after.session = SESSION_INDEX_WIDTH'(order.session);
          after.client_order_id = order.client_order_id;
          after.account = order.account;
          after.instrument = order.instrument;
          after.side = order.side == SIDE_SELL;
          after.live.price = order.price;
          after.live.leaves = order.quantity;
          after.live.unit_notional = UNIT_NOTIONAL_WIDTH'(unit_notional);
          after.live.open_notional = NOTIONAL_WIDTH'(wide_t'(order.quantity) * unit_notional);
        end
        ORDER_CANCEL: after.cancel_pending = 1'b1;
        default: begin
          after.replace_pending = 1'b1;
          after.requested.leaves = order.quantity;
          after.requested.open_notional = NOTIONAL_WIDTH'(wide_t'(order.quantity) * unit_notional);
        end
      endcase
      return after;
    endfunction

    // A report on the entry it names, or no hit when the entry is not the report's.
    function report_effect_t report_effect(input order_entry_t entry, input lane_t report);
      report_effect_t effect = '0;
      order_entry_t after = entry;
      wide_t fill;
      wide_t carried_unit;
      effect.after = entry;
      if (report.framing_error || report.bad_field || !same_place(entry, report)) return effect;
      effect.hit   = 1'b1;
      carried_unit = unit_notional_of(report.price, int'(report.instrument));
      case (report.event_type)
        REPORT_ACK: begin
          if (report.request == ORDER_NEW) begin
            after.acknowledged = 1'b1;
          end else if (report.request == ORDER_REPLACE) begin
            after.live.price = report.price;
            after.live.leaves = report.quantity;
            after.live.unit_notional = UNIT_NOTIONAL_WIDTH'(carried_unit);
            after.live.open_notional = NOTIONAL_WIDTH'(wide_t'(report.quantity) * carried_unit);
            after.replace_pending = 1'b0;
            effect.close = report.quantity == '0;
          end
        end
        REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
          fill = wide_t'(report.quantity);
          effect.fill = 1'b1;
          effect.overfill = fill > wide_t'(entry.live.leaves);
          effect.fill_release = fill * wide_t'(entry.live.unit_notional);
          effect.executed_added = fill * magnitude(report.price) *
              wide_t'(multiplier_of(int'(report.instrument)));
          if (fill >= wide_t'(entry.live.leaves)) begin
            after.live.leaves = '0;
            after.live.open_notional = '0;
          end else begin
            after.live.leaves = entry.live.leaves - report.quantity;
            after.live.open_notional =
                NOTIONAL_WIDTH'(wide_t'(entry.live.open_notional) - effect.fill_release);
          end
          effect.close = after.live.leaves == '0 && !after.replace_pending;
        end
        REPORT_CANCEL_ACK, REPORT_UNSOLICITED: effect.close = 1'b1;
        REPORT_REJECT: begin
          if (report.request == ORDER_NEW) begin
            effect.close = 1'b1;
          end else if (report.request == ORDER_REPLACE) begin
            after.live.price = report.price;
            after.live.leaves = report.quantity;
            after.live.unit_notional = UNIT_NOTIONAL_WIDTH'(carried_unit);
            after.live.open_notional = NOTIONAL_WIDTH'(wide_t'(report.quantity) * carried_unit);
            after.replace_pending = 1'b0;
            effect.close = report.quantity == '0;
          end else begin
            after.cancel_pending = 1'b0;
            after.cancel_requested = 1'b0;
            effect.rewalk = 1'b1;
          end
        end
        default: ;
      endcase
      effect.after = effect.close ? '0 : after;
      return effect;
    endfunction

    // TOKEN BUCKET
    function logic [TOKEN_WIDTH:0] refill_of(input int account, input logic [TOD_WIDTH-1:0] tod);
      logic [TOD_WIDTH-1:0] elapsed = tod - account_states[account].bucket_time;
      wide_t product;
      if (elapsed >= BACKWARD_STEP) elapsed = '0;
      product = wide_t'(elapsed) * wide_t'(accounts[account].rate);
      return product > wide_t'(REFILL_SATURATED) ? REFILL_SATURATED : (TOKEN_WIDTH + 1)'(product);
    endfunction

    function logic [TOKEN_WIDTH-1:0] level_after_refill(input int account,
                                                        input logic [TOKEN_WIDTH:0] refill);
      wide_t level = wide_t'(account_states[account].bucket_level) + wide_t'(refill);
      wide_t burst = wide_t'(accounts[account].burst) << TOKEN_FRACTION_WIDTH;
      return TOKEN_WIDTH'(level > burst ? burst : level);
    endfunction

    // POSITION AND ACCOUNT EFFECTS
    // Moves one position by a change in open quantity and a fill, allocating the lowest free way
    // for a new entry and freeing an entry that ends all zero.
    function void move_position(input int account, input int instrument, input bit sell,
                                input longint delta_quantity, input longint fill, output int set,
                                output int way);
      position_entry_t entry;
      set = position_set_of(account, instrument);
      way = find_position(account, instrument);
      if (way < 0) begin
        way = free_position_way(set);
        if (way < 0) begin
          $error("model: position set %0d has no way for account %0d instrument %0d", set, account,
                 instrument);
          return;
        end
        entry = '0;
        entry.valid = 1'b1;
        entry.account = ACCOUNT_FIELD_WIDTH'(account);
        entry.instrument = INSTRUMENT_FIELD_WIDTH'(instrument);
      end else begin
        entry = positions[set][way];
      end
      if (sell) entry.open_sell = POSITION_WIDTH'(longint'(entry.open_sell) + delta_quantity);
      else entry.open_buy = POSITION_WIDTH'(longint'(entry.open_buy) + delta_quantity);
      entry.net = POSITION_WIDTH'(longint'(entry.net) + (sell ? -fill : fill));
      if (entry.net == '0 && entry.open_buy == '0 && entry.open_sell == '0) entry = '0;
      positions[set][way] = entry;
    endfunction

    function void move_account(input int account, input wide_t open_before, input wide_t open_after,
                               input wide_t executed_added);
      wide_t open_notional = wide_t'(account_states[account].open_notional) + open_after - open_before;
      wide_t executed = wide_t'(account_states[account].executed_notional) + executed_added;
      account_states[account].open_notional = NOTIONAL_WIDTH'(open_notional);
      account_states[account].executed_notional = NOTIONAL_WIDTH'(saturate_notional(executed));
    endfunction

    // ORDER
    // static_reason is the first failing static check (0x01 to 0x12) as the rest of the gate
    // decides it, and session_rate whether the session bucket lacks a token.
    function order_result_t apply_order(input lane_t order, input reason_e static_reason,
                                        input bit session_rate);
      order_result_t result;
      int account = int'(order.account);
      int instrument = int'(order.instrument);
      int session = int'(order.session);
      bit is_new = order.event_type == ORDER_NEW;
      bit is_cancel = order.event_type == ORDER_CANCEL;
      bit is_replace = order.event_type == ORDER_REPLACE;
      bit well_formed = !order.framing_error && !order.bad_field;
      bit in_tables = static_reason == REASON_NONE || static_reason > REASON_UNKNOWN_INSTRUMENT;
      bit takes_token;
      position_entry_t position;
      account_state_t state;
      order_entry_t entry;
      wide_t credit;
      longint net;

      result = empty_order_result();
      result.reason = static_reason;
      result.sell = order.side == SIDE_SELL;
      result.order_set = open_set_of(session, order.client_order_id);
      result.position_set = position_set_of(account, instrument);

      // Account bucket refill, left out for an order of the disabled gate
      result.bucket_used = well_formed && !order.disabled && account < ACCOUNTS;
      if (result.bucket_used) begin
        result.bucket_time_before = account_states[account].bucket_time;
        result.refill = refill_of(account, order.tod);
        result.level_refilled = level_after_refill(account, result.refill);
      end

      // Entry named by a cancel or replace
      if (in_tables) begin
        result.order_way = find_order(session, order.client_order_id);
        if (result.order_way >= 0) begin
          entry = orders[result.order_set][result.order_way];
          result.entry_before = entry;
          result.matched = !is_new && entry.account == order.account &&
              entry.instrument == order.instrument;
          if (result.matched) result.sell = entry.side;
        end
        result.position_way = find_position(account, instrument);
        result.position_found = result.position_way >= 0;
        position = position_of(account, instrument);
        state = account_states[account];
        result.position_before = position;
        result.account_before = state;
      end

      // Order-table flags
      if (is_new) begin
        result.order_flags.duplicate = result.order_way >= 0;
        result.order_flags.set_full  = result.order_way < 0 && free_order_way(result.order_set) < 0;
      end else if (is_cancel || is_replace) begin
        result.order_flags.unknown_order   = !result.matched;
        result.order_flags.cancel_pending  = result.matched && entry.cancel_pending;
        result.order_flags.replace_pending = is_replace && result.matched && entry.replace_pending;
      end

      // Deltas
      if (in_tables) result.unit_notional = unit_notional_of(order.price, instrument);
      result.order_notional = wide_t'(order.quantity) * result.unit_notional;
      if (is_new) begin
        result.delta_quantity = longint'(order.quantity);
        result.delta_notional = result.order_notional;
        result.check_position = 1'b1;
        result.check_credit   = 1'b1;
      end else if (is_replace && result.matched) begin
        order_entry_t replaced = order_effect(entry, order);
        result.delta_quantity = longint'(reserved_quantity(replaced)) -
            longint'(reserved_quantity(entry));
        result.delta_notional = reserved_notional(replaced) - reserved_notional(entry);
        result.check_position = result.delta_quantity > 0;
        result.check_credit = result.delta_notional != '0;
      end

      // Exposure flags
      if (in_tables && (is_new || is_replace)) begin
        net = longint'(position.net);
        result.flags.set_full = is_new && !result.position_found &&
            free_position_way(result.position_set) < 0;
        if (result.check_position) begin
          if (result.sell) begin
            result.flags.short_sell_restricted =
                instruments[instrument].short_sell_restricted[accounts[account].account_class] &&
                longint'(position.open_sell) + result.delta_quantity - net > 0;
            result.flags.short_limit = longint'(position.open_sell) + result.delta_quantity - net >
                limit_in_range(accounts[account].short_limit, 64'sd1 <<< 47);
          end else begin
            result.flags.long_limit = net + longint'(position.open_buy) + result.delta_quantity >
                limit_in_range(accounts[account].long_limit, (64'sd1 <<< 47) - 1);
          end
        end
        if (result.check_credit) begin
          credit = credit_used(state) + result.delta_notional;
          result.flags.credit_overflow = credit >= NOTIONAL_CEILING;
          result.flags.credit_limit = credit > wide_t'(accounts[account].credit_limit);
        end
        result.flags.account_rate = result.bucket_used && result.level_refilled < ONE_TOKEN;
      end

      // Decision by priority
      if (static_reason == REASON_NONE) begin
        result.loop_checked = 1'b1;
        if (result.order_flags.duplicate) result.reason = REASON_DUPLICATE;
        else if (result.order_flags.unknown_order) result.reason = REASON_UNKNOWN_ORDER;
        else if (result.order_flags.cancel_pending) result.reason = REASON_CANCEL_PENDING;
        else if (result.order_flags.replace_pending) result.reason = REASON_REPLACE_PENDING;
        else if (result.order_flags.set_full) result.reason = REASON_ORDER_SET_FULL;
        else if (result.flags.set_full) result.reason = REASON_POSITION_SET_FULL;
        else if (result.flags.short_sell_restricted) result.reason = REASON_SHORT_SELL_RESTRICTED;
        else if (result.flags.long_limit) result.reason = REASON_LONG_LIMIT;
        else if (result.flags.short_limit) result.reason = REASON_SHORT_LIMIT;
        else if (result.flags.credit_overflow) result.reason = REASON_CREDIT_OVERFLOW;
        else if (result.flags.credit_limit) result.reason = REASON_CREDIT_LIMIT;
        else if ((is_new || is_replace) && session_rate) result.reason = REASON_SESSION_RATE;
        else if (result.flags.account_rate) result.reason = REASON_ACCOUNT_RATE;
        else result.reason = REASON_NONE;
      end

      // Effects of an accepted order
      if (result.reason == REASON_NONE) begin
        result.entry_after = order_effect(entry, order);
        if (is_new) result.order_way = free_order_way(result.order_set);
        orders[result.order_set][result.order_way] = result.entry_after;
        if (!is_cancel) begin
          move_position(account, instrument, result.sell, result.delta_quantity, 0,
                        result.position_set, result.position_way);
          move_account(account, '0, result.delta_notional, '0);
        end
      end else begin
        result.entry_after = result.entry_before;
      end

      // Bucket write back, accepted or not
      if (result.bucket_used) begin
        takes_token = result.reason == REASON_NONE && (is_new || is_replace);
        account_states[account].bucket_level = result.level_refilled - (takes_token ? ONE_TOKEN : '0);
        account_states[account].bucket_time = order.tod;
      end

      // Audit figures
      if (in_tables) begin
        result.position_after = position_of(account, instrument);
        result.account_after = account_states[account];
        result.figures.position_before = worst_case(result.position_before, result.sell);
        result.figures.credit_before = NOTIONAL_WIDTH'(credit_used(result.account_before));
        if (result.reason == REASON_NONE) begin
          result.figures.position_after = worst_case(result.position_after, result.sell);
          result.figures.credit_after   = NOTIONAL_WIDTH'(credit_used(result.account_after));
        end else begin
          result.figures.position_after = result.figures.position_before;
          result.figures.credit_after   = result.figures.credit_before;
        end
        result.figures_exact = credit_used(result.account_before) < NOTIONAL_CEILING &&
            credit_used(result.account_after) < NOTIONAL_CEILING;
      end else begin
        result.figures_exact = 1'b1;
      end
      return result;
    endfunction

    // REPORT
    function report_result_t apply_report(input lane_t report);
      report_result_t result;
      report_effect_t effect;
      int account = int'(report.account);
      int instrument = int'(report.instrument);
      int position_set;
      int position_way;
      wide_t notional_before;
      wide_t notional_after;

      result = empty_report_result();
      result.figures_exact = 1'b1;
      result.malformed = report.framing_error || report.bad_field;
      if (result.malformed || int'(report.session) >= SESSIONS) return result;
      result.order_set = open_set_of(int'(report.session), report.client_order_id);
      result.order_way = find_order(int'(report.session), report.client_order_id);
      if (result.order_way < 0) return result;
      result.entry_before = orders[result.order_set][result.order_way];
      effect = report_effect(result.entry_before, report);
      if (!effect.hit) begin
        result.order_way = -1;
        return result;
      end

      result.hit = 1'b1;
      result.overfill = effect.overfill;
      result.close = effect.close;
      result.rewalk = effect.rewalk;
      result.executed_added = effect.executed_added;
      result.fill_release = effect.fill_release;
      result.sell = result.entry_before.side;
      result.position_set = position_set_of(account, instrument);
      result.position_way = find_position(account, instrument);
      result.position_before = position_of(account, instrument);
      result.account_before = account_states[account];
      result.entry_after = effect.after;
      orders[result.order_set][result.order_way] = effect.after;

      // Reservation change
      notional_before = reserved_notional(result.entry_before);
      notional_after = reserved_notional(effect.after);
      result.delta_quantity = longint'(reserved_quantity(effect.after)) -
          longint'(reserved_quantity(result.entry_before));
      result.delta_notional = notional_after - notional_before;
      move_position(account, instrument, result.sell, result.delta_quantity,
                    effect.fill ? longint'(report.quantity) : 0, position_set, position_way);
      move_account(account, notional_before, notional_after, effect.executed_added);
      result.position_after = position_of(account, instrument);
      result.account_after = account_states[account];

      result.figures.position_before = worst_case(result.position_before, result.sell);
      result.figures.position_after = worst_case(result.position_after, result.sell);
      result.figures.credit_before = NOTIONAL_WIDTH'(credit_used(result.account_before));
      result.figures.credit_after = NOTIONAL_WIDTH'(credit_used(result.account_after));
      result.figures_exact = credit_used(result.account_before) < NOTIONAL_CEILING &&
          credit_used(result.account_after) < NOTIONAL_CEILING;
      return result;
    endfunction

    // STATE TABLE ACCESS
    // A register access through the report lane. Returns the row as it stands after the access.
    function logic [ACCOUNT_STATE_WIDTH-1:0] apply_access(
        input lane_t record, input logic [TABLE_DATA_WORDS*32-1:0] image);
      int row = int'(record.access.row);
      int way = int'(record.access.way);
      if (record.access.table_id == TABLE_POSITION) begin
        if (record.access.write) positions[row][way] = image[POSITION_ENTRY_WIDTH-1:0];
        return ACCOUNT_STATE_WIDTH'(positions[row][way]);
      end
      if (record.access.write) account_states[row] = image[ACCOUNT_STATE_WIDTH-1:0];
      return account_states[row];
    endfunction

    function account_state_t read_account_state(input int account);
      return account_states[account];
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
