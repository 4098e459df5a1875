module erd_exposure_tb;
  import erd_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int SETTLE_WINDOWS = 8;
  localparam int RANDOM_WINDOWS = 4000;
  localparam int RANDOM_CHUNKS = 8;
  localparam int PAIR_ROUNDS = 6;
  localparam int FLUSH_WRITES = HISTORY_DEPTH + 1;
  localparam int RING = 8;
  localparam int TOD_STEP = 3;
  localparam int LANES = 2;
  localparam int LANE_ORDER = 0;
  localparam int ROW_DATA_WIDTH = TABLE_DATA_WORDS * 32;
  localparam int MAX_FAIL_PRINTS = 40;
  localparam int PERCENT = 100;

  localparam logic [TOKEN_WIDTH-1:0] ONE_TOKEN = TOKEN_WIDTH'(1) << TOKEN_FRACTION_WIDTH;
  localparam logic [TOKEN_WIDTH:0] REFILL_MAX = '1;
  localparam logic [RATE_WIDTH-1:0] FAST_RATE = '1;
  localparam logic [RATE_WIDTH-1:0] TOKEN_PER_1024_NS = RATE_WIDTH'(1) << 22;
  localparam logic [NOTIONAL_WIDTH-1:0] NOTIONAL_MAX = '1;
  localparam logic signed [PRICE_WIDTH-1:0] PRICE_MAX = {1'b0, {(PRICE_WIDTH - 1) {1'b1}}};
  localparam logic signed [PRICE_WIDTH-1:0] PRICE_MIN = {1'b1, {(PRICE_WIDTH - 1) {1'b0}}};
  localparam longint OPEN_MAX = (longint'(1) << POSITION_WIDTH) - 1;
  localparam longint NET_MAX = (longint'(1) << (POSITION_WIDTH - 1)) - 1;
  localparam longint NET_MIN = -(longint'(1) << (POSITION_WIDTH - 1));

  typedef logic signed [127:0] wide_t;
  localparam wide_t NOTIONAL_LIMIT = wide_t'(1) << NOTIONAL_WIDTH;

  // CLOCK, RESET AND RESULTS
  logic clk;
  // verilator lint_off SYNCASYNCNET
  logic rst_n = 1'b0;  // checkers sample the asynchronous reset on the clock in disable iff
  // verilator lint_on SYNCASYNCNET
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  initial clk = 1'b0;
  always #(CLOCK_HALF_PERIOD) clk = ~clk;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_FAIL_PRINTS) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom() % PERCENT) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic logic [ROW_DATA_WIDTH-1:0] random_row();
    logic [ROW_DATA_WIDTH-1:0] bits = '0;
    for (int chunk = 0; chunk < ROW_DATA_WIDTH; chunk += 32) begin
      bits = {bits[ROW_DATA_WIDTH-33:0], $urandom()};
    end
    return bits;
  endfunction

  // DUT
  logic [PHASE_WIDTH-1:0] phase_q = '0;
  lane_t order_w1 = LANE_IDLE;
  lane_t report_w1 = LANE_IDLE;
  logic init_active = 1'b0;
  logic [INIT_ROW_WIDTH-1:0] init_row = '0;
  instrument_row_t instrument_w2 = '0;
  account_row_t account_w2 = '0;
  order_products_t order_products_w4 = '0;
  report_products_t report_products_w4 = '0;
  logic [TOKEN_WIDTH:0] refill_w4 = '0;
  logic apply_valid_a0 = 1'b0;
  logic apply_report_a0 = 1'b0;
  lane_t apply_event_a0 = LANE_IDLE;
  logic apply_valid_a1 = 1'b0;
  logic apply_report_a1 = 1'b0;
  lane_t apply_event_a1 = LANE_IDLE;
  logic apply_accept_a1 = 1'b0;
  logic otable_hit_a0 = 1'b0;
  order_entry_t otable_old_a0 = '0;
  order_entry_t otable_new_a0 = '0;
  logic [ROW_DATA_WIDTH-1:0] state_write_row = '0;

  exposure_flags_t flags_a1;
  logic [TOD_WIDTH-1:0] bucket_time_w3;
  logic audit_valid_a2;
  audit_figures_t audit_figures_a2;
  logic read_valid_a1;
  logic [ACCOUNT_STATE_WIDTH-1:0] read_row_a1;

  erd_exposure dut (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ingress_all_phase_q           (phase_q),
      .ingress_all_order_w1          (order_w1),
      .ingress_all_report_w1         (report_w1),
      .regs_all_init_active_q        (init_active),
      .regs_all_init_row_q           (init_row),
      .tables_all_order_instrument_w2(instrument_w2),
      .tables_all_order_account_w2   (account_w2),
      .mul_all_order_products_w4     (order_products_w4),
      .mul_all_report_products_w4    (report_products_w4),
      .kill_expo_refill_w4           (refill_w4),
      .eval_all_apply_valid_a0       (apply_valid_a0),
      .eval_all_apply_report_a0      (apply_report_a0),
      .eval_all_apply_event_a0       (apply_event_a0),
      .eval_all_apply_valid_a1       (apply_valid_a1),
      .eval_all_apply_report_a1      (apply_report_a1),
      .eval_all_apply_event_a1       (apply_event_a1),
      .eval_all_apply_accept_a1      (apply_accept_a1),
      .otable_expo_hit_a0            (otable_hit_a0),
      .otable_expo_old_entry_a0      (otable_old_a0),
      .otable_expo_new_entry_a0      (otable_new_a0),
      .regs_state_write_row_q        (state_write_row),
      .expo_eval_flags_a1            (flags_a1),
      .expo_kill_bucket_time_w3      (bucket_time_w3),
      .expo_audit_valid_a2           (audit_valid_a2),
      .expo_audit_figures_a2         (audit_figures_a2),
      .expo_regs_read_valid_a1       (read_valid_a1),
      .expo_regs_read_row_a1         (read_row_a1)
  );

  // Builders, model helpers and the driver take whole records and plain integers and read only
  // the fields and bits they name.
  // verilator lint_off UNUSEDSIGNAL
  // CONFIGURATION PLAYED BY THE TESTBENCH
  account_row_t account_config[ACCOUNTS];
  logic [ACCOUNT_CLASSES-1:0] short_sell_config[int];
  logic [MULTIPLIER_WIDTH-1:0] multiplier_config[int];

  function automatic logic [MULTIPLIER_WIDTH-1:0] multiplier_of(input int instrument);
    return multiplier_config.exists(instrument) ? multiplier_config[instrument] : 1;
  endfunction

  function automatic logic [ACCOUNT_CLASSES-1:0] short_sell_of(input int instrument);
    return short_sell_config.exists(instrument) ? short_sell_config[instrument] : '0;
  endfunction

  task automatic set_account(input int account, input logic [NOTIONAL_WIDTH-1:0] credit_limit,
                             input logic [POSITION_WIDTH-1:0] long_limit,
                             input logic [POSITION_WIDTH-1:0] short_limit,
                             input logic [BURST_WIDTH-1:0] burst, input logic [RATE_WIDTH-1:0] rate,
                             input logic [ACCOUNT_CLASS_WIDTH-1:0] account_class);
    account_config[account] = '0;
    account_config[account].valid = 1'b1;
    account_config[account].credit_limit = credit_limit;
    account_config[account].long_limit = long_limit;
    account_config[account].short_limit = short_limit;
    account_config[account].burst = burst;
    account_config[account].rate = rate;
    account_config[account].account_class = account_class;
  endtask

  // EVENTS
  typedef struct packed {
    logic present;
    int window;
    lane_t record;
    logic static_reject;
    logic tod_given;
    logic [ROW_DATA_WIDTH-1:0] write_row;
    account_row_t account_config;
    logic short_sell_bit;
    order_products_t order_products;
    report_products_t report_products;
    logic [TOKEN_WIDTH:0] refill;
    logic hit;
    logic order_reason;
    order_entry_t old_entry;
    order_entry_t new_entry;
  } tb_event_t;

  localparam tb_event_t NO_EVENT = '0;

  longint next_client_order_id = 1;

  function automatic wide_t unit_notional(input longint price, input int instrument);
    longint magnitude = price < 0 ? -price : price;
    return wide_t'(magnitude) * wide_t'(multiplier_of(instrument));
  endfunction

  function automatic tb_event_t order_event(
      input int account, input int instrument, input longint client_order_id,
      input order_type_e order_type, input bit sell, input int unsigned quantity, input int price,
      input int arrival_phase);
    tb_event_t event_record = NO_EVENT;
    event_record.present = 1'b1;
    event_record.record.kind = EVENT_ORDER;
    event_record.record.event_type = order_type;
    event_record.record.side = sell ? SIDE_SELL : SIDE_BUY;
    event_record.record.account = ACCOUNT_FIELD_WIDTH'(account);
    event_record.record.instrument = INSTRUMENT_FIELD_WIDTH'(instrument);
    event_record.record.client_order_id = COID_WIDTH'(client_order_id);
    event_record.record.quantity = QUANTITY_WIDTH'(quantity);
    event_record.record.price = PRICE_WIDTH'(price);
    event_record.record.arrival_phase = PHASE_WIDTH'(arrival_phase);
    return event_record;
  endfunction

  function automatic tb_event_t new_order(input int account, input int instrument, input bit sell,
                                          input int unsigned quantity, input int price,
                                          input int arrival_phase);
    tb_event_t event_record = order_event(
        account, instrument, next_client_order_id, ORDER_NEW, sell, quantity, price, arrival_phase
    );
    next_client_order_id++;
    return event_record;
  endfunction

  function automatic tb_event_t report_event(
      input int account, input int instrument, input longint client_order_id,
      input report_type_e report_type, input order_type_e request, input int unsigned quantity,
      input int price, input int arrival_phase);
    tb_event_t event_record = NO_EVENT;
    event_record.present = 1'b1;
    event_record.record.kind = EVENT_REPORT;
    event_record.record.event_type = report_type;
    event_record.record.request = request;
    event_record.record.account = ACCOUNT_FIELD_WIDTH'(account);
    event_record.record.instrument = INSTRUMENT_FIELD_WIDTH'(instrument);
    event_record.record.client_order_id = COID_WIDTH'(client_order_id);
    event_record.record.quantity = QUANTITY_WIDTH'(quantity);
    event_record.record.price = PRICE_WIDTH'(price);
    event_record.record.arrival_phase = PHASE_WIDTH'(arrival_phase);
    return event_record;
  endfunction

  function automatic tb_event_t access_event(input table_e table_id, input int row, input int way,
                                             input bit write,
                                             input logic [ROW_DATA_WIDTH-1:0] write_row);
    tb_event_t event_record = NO_EVENT;
    event_record.present = 1'b1;
    event_record.record.kind = EVENT_ACCESS;
    event_record.record.access.table_id = table_id;
    event_record.record.access.row = 24'(row);
    event_record.record.access.way = WAY_WIDTH'(way);
    event_record.record.access.write = write;
    event_record.record.arrival_phase = PHASE_WIDTH'(PHASE_REPORT_WRITE);
    event_record.write_row = write_row;
    return event_record;
  endfunction

  function automatic tb_event_t with_tod(input tb_event_t event_record, input longint tod);
    event_record.record.tod = TOD_WIDTH'(tod);
    event_record.tod_given  = 1'b1;
    return event_record;
  endfunction

  function automatic tb_event_t with_price(input tb_event_t event_record,
                                           input logic signed [PRICE_WIDTH-1:0] price);
    event_record.record.price = price;
    return event_record;
  endfunction

  // framing error or bad field: rejected, and no bucket refill or stamp
  function automatic tb_event_t malformed(input tb_event_t event_record, input bit framing);
    event_record.record.framing_error = framing;
    event_record.record.bad_field = !framing;
    event_record.static_reject = 1'b1;
    return event_record;
  endfunction

  function automatic tb_event_t rejected_statically(input tb_event_t event_record);
    event_record.static_reject = 1'b1;
    return event_record;
  endfunction

  // SCRIPT
  tb_event_t script_order[$];
  tb_event_t script_report[$];
  bit traffic_on = 1'b0;

  task automatic add_window(input tb_event_t order_entry, input tb_event_t report_entry);
    script_order.push_back(order_entry);
    script_report.push_back(report_entry);
  endtask

  task automatic drain();
    while (script_order.size() != 0) @(negedge clk);
    repeat (SETTLE_WINDOWS * PHASES) @(negedge clk);
  endtask

  // MODEL STATE
  position_entry_t model_position[POSITION_SETS][WAYS];
  account_state_t model_account[ACCOUNTS];
  order_entry_t model_orders[logic [SESSION_INDEX_WIDTH+COID_WIDTH-1:0]];
  int last_account_touch[ACCOUNTS];

  // COVERAGE COUNTS
  int flag_count[$bits(exposure_flags_t)];
  int accepted_orders = 0;
  int rejected_orders = 0;
  int saturated_executed = 0;
  int freed_entries = 0;
  int dropped_reports = 0;
  int wrap_refills = 0;
  int bucket_time_checks = 0;
  int position_bypass_hits = 0;
  int position_history_hits = 0;
  int account_bypass_hits = 0;
  int account_history_hits = 0;
  int dropped_writes = 0;
  int access_reads = 0;
  int pair_seen[4][4];

  function automatic logic [SESSION_INDEX_WIDTH+COID_WIDTH-1:0] order_key(input lane_t record);
    return {record.session[SESSION_INDEX_WIDTH-1:0], record.client_order_id};
  endfunction

  function automatic int account_index(input lane_t record);
    if (record.kind == EVENT_ACCESS) return int'(record.access.row) % ACCOUNTS;
    return int'(record.account) % ACCOUNTS;
  endfunction

  function automatic bit account_known(input lane_t record);
    return int'(record.account) < ACCOUNTS;
  endfunction

  function automatic int position_set(input lane_t record);
    if (record.kind == EVENT_ACCESS) return int'(record.access.row) % POSITION_SETS;
    return int'(position_set_hash(record.account, record.instrument));
  endfunction

  function automatic longint reserved_quantity(input order_entry_t entry);
    if (!entry.valid) return 0;
    if (entry.replace_pending && entry.requested.leaves > entry.live.leaves) begin
      return longint'(entry.requested.leaves);
    end
    return longint'(entry.live.leaves);
  endfunction

  function automatic wide_t reserved_notional(input order_entry_t entry);
    if (!entry.valid) return 0;
    if (entry.replace_pending && entry.requested.open_notional > entry.live.open_notional) begin
      return wide_t'(entry.requested.open_notional);
    end
    return wide_t'(entry.live.open_notional);
  endfunction

  // position lookup: matching way, else lowest free way
  function automatic void find_position(input lane_t record, output int set, output int way,
                                        output bit found, output bit free_way);
    set = position_set(record);
    found = 1'b0;
    free_way = 1'b0;
    way = 0;
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      position_entry_t entry = model_position[set][candidate];
      if (!found && entry.valid && entry.account == record.account
          && entry.instrument == record.instrument) begin
        found = 1'b1;
        way   = candidate;
      end
    end
    if (!found) begin
      for (int candidate = WAYS - 1; candidate >= 0; candidate--) begin
        if (!model_position[set][candidate].valid) begin
          free_way = 1'b1;
          way = candidate;
        end
      end
    end
  endfunction

  function automatic longint clamp_open(input longint value);
    if (value < 0) return 0;
    if (value > OPEN_MAX) return OPEN_MAX;
    return value;
  endfunction

  function automatic longint clamp_net(input longint value);
    if (value < NET_MIN) return NET_MIN;
    if (value > NET_MAX) return NET_MAX;
    return value;
  endfunction

  function automatic logic [NOTIONAL_WIDTH-1:0] clamp_notional(input wide_t value);
    if (value < 0) return '0;
    if (value >= NOTIONAL_LIMIT) return NOTIONAL_MAX;
    return value[NOTIONAL_WIDTH-1:0];
  endfunction

  function automatic logic [NOTIONAL_WIDTH-1:0] credit_used(input account_state_t row);
    return clamp_notional(wide_t'(row.open_notional) + wide_t'(row.executed_notional));
  endfunction

  function automatic logic [POSITION_WIDTH-1:0] worst_case(input position_entry_t row,
                                                           input bit sell);
    longint net = longint'(row.net);
    longint value = sell ? longint'(row.open_sell) - net : net + longint'(row.open_buy);
    return POSITION_WIDTH'(clamp_net(value));
  endfunction

  function automatic logic [TOKEN_WIDTH-1:0] refilled_level(input account_state_t row,
                                                            input logic [TOKEN_WIDTH:0] refill,
                                                            input logic [BURST_WIDTH-1:0] burst);
    longint sum = longint'(row.bucket_level) + longint'(refill);
    longint ceiling = longint'(burst) << TOKEN_FRACTION_WIDTH;
    return TOKEN_WIDTH'(sum > ceiling ? ceiling : sum);
  endfunction

  // OPEN-ORDER TABLE PLAYED BY THE TESTBENCH
  function automatic order_entry_t carried_terms(input order_entry_t entry, input lane_t record);
    wide_t unit = unit_notional(longint'(record.price), int'(record.instrument));
    entry.live.price = record.price;
    entry.live.leaves = record.quantity;
    entry.live.unit_notional = UNIT_NOTIONAL_WIDTH'(unit);
    entry.live.open_notional = NOTIONAL_WIDTH'(unit * wide_t'(record.quantity));
    entry.replace_pending = 1'b0;
    if (entry.live.leaves == 0) entry.valid = 1'b0;
    return entry;
  endfunction

  function automatic order_entry_t report_effect(input order_entry_t entry, input lane_t record);
    order_entry_t result = entry;
    longint fill = longint'(record.quantity);
    case (record.event_type)
      REPORT_ACK: begin
        if (record.request == ORDER_NEW) result.acknowledged = 1'b1;
        else if (record.request == ORDER_REPLACE) result = carried_terms(entry, record);
      end
      REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
        longint leaves = longint'(entry.live.leaves);
        if (fill >= leaves) begin
          result.live.leaves = '0;
          result.live.open_notional = '0;
        end else begin
          result.live.leaves = QUANTITY_WIDTH'(leaves - fill);
          result.live.open_notional = NOTIONAL_WIDTH'(wide_t'(entry.live.open_notional)
              - wide_t'(fill) * wide_t'(entry.live.unit_notional));
        end
        if (result.live.leaves == 0 && !entry.replace_pending) result.valid = 1'b0;
      end
      REPORT_CANCEL_ACK, REPORT_UNSOLICITED: result.valid = 1'b0;
      REPORT_REJECT: begin
        if (record.request == ORDER_NEW) result.valid = 1'b0;
        else if (record.request == ORDER_REPLACE) result = carried_terms(entry, record);
        else result.cancel_pending = 1'b0;
      end
      default: ;
    endcase
    return result;
  endfunction

  // a0 images and the loop reasons of the open-order table
  function automatic tb_event_t present_entries(input tb_event_t event_record);
    lane_t record = event_record.record;
    logic [SESSION_INDEX_WIDTH+COID_WIDTH-1:0] key = order_key(record);
    bit exists = model_orders.exists(key) && model_orders[key].valid;
    order_entry_t entry = exists ? model_orders[key] : '0;
    bit key_matches = exists && entry.account == record.account && entry.instrument == record.instrument;
    event_record.hit = 1'b0;
    event_record.order_reason = 1'b0;
    event_record.old_entry = '0;
    event_record.new_entry = '0;
    if (record.kind == EVENT_ORDER) begin
      case (record.event_type)
        ORDER_NEW: begin
          wide_t unit = unit_notional(longint'(record.price), int'(record.instrument));
          event_record.order_reason = exists;
          if (!exists) begin
            event_record.new_entry.valid = 1'b1;
            event_record.new_entry.session = record.session[SESSION_INDEX_WIDTH-1:0];
            event_record.new_entry.client_order_id = record.client_order_id;
            event_record.new_entry.account = record.account;
            event_record.new_entry.instrument = record.instrument;
            event_record.new_entry.side = record.side == SIDE_SELL;
            event_record.new_entry.live.price = record.price;
            event_record.new_entry.live.leaves = record.quantity;
            event_record.new_entry.live.unit_notional = UNIT_NOTIONAL_WIDTH'(unit);
            event_record.new_entry.live.open_notional = NOTIONAL_WIDTH'(
                unit * wide_t'(record.quantity));
          end
        end
        ORDER_CANCEL: begin
          event_record.hit = key_matches;
          event_record.order_reason = !key_matches || entry.cancel_pending;
          if (key_matches) begin
            event_record.old_entry = entry;
            event_record.new_entry = entry;
            event_record.new_entry.cancel_pending = 1'b1;
          end
        end
        default: begin
          wide_t unit = unit_notional(longint'(record.price), int'(record.instrument));
          event_record.hit = key_matches;
          event_record.order_reason = !key_matches || entry.cancel_pending || entry.replace_pending;
          if (key_matches) begin
            event_record.old_entry = entry;
            event_record.new_entry = entry;
            if (!event_record.order_reason) begin
              event_record.new_entry.replace_pending = 1'b1;
              event_record.new_entry.requested.leaves = record.quantity;
              event_record.new_entry.requested.open_notional = NOTIONAL_WIDTH'(
                  unit * wide_t'(record.quantity));
            end
          end
        end
      endcase
    end else if (record.kind == EVENT_REPORT && !record.framing_error && !record.bad_field) begin
      event_record.hit = key_matches;
      if (key_matches) begin
        event_record.old_entry = entry;
        event_record.new_entry = report_effect(entry, record);
      end
    end
    return event_record;
  endfunction

  // EXPOSURE MODEL
  function automatic exposure_flags_t model_flags(input tb_event_t event_record);
    lane_t record = event_record.record;
    exposure_flags_t flags = '0;
    longint quantity_delta = reserved_quantity(
        event_record.new_entry
    ) - reserved_quantity(
        event_record.old_entry
    );
    wide_t notional_delta = reserved_notional(
        event_record.new_entry
    ) - reserved_notional(
        event_record.old_entry
    );
    int set;
    int way;
    bit found;
    bit free_way;
    position_entry_t row;
    account_state_t account;
    longint net;
    longint worst_short;
    wide_t credit;
    bit new_event = record.event_type == ORDER_NEW;
    bit sell = new_event ? record.side == SIDE_SELL : event_record.old_entry.side;
    find_position(record, set, way, found, free_way);
    row = found ? model_position[set][way] : '0;
    account = model_account[account_index(record)];
    net = longint'(row.net);
    worst_short = longint'(row.open_sell) + quantity_delta - net;
    flags.set_full = new_event && !found && !free_way;
    if (new_event || quantity_delta > 0) begin
      if (sell) begin
        flags.short_limit = worst_short > longint'(event_record.account_config.short_limit);
        flags.short_sell_restricted = event_record.short_sell_bit && worst_short > 0;
      end else begin
        flags.long_limit = net + longint'(row.open_buy) + quantity_delta
            > longint'(event_record.account_config.long_limit);
      end
    end
    credit = wide_t'(account.open_notional) + wide_t'(account.executed_notional) + notional_delta;
    if (new_event || notional_delta > 0) begin
      flags.credit_limit = credit > wide_t'(event_record.account_config.credit_limit);
      flags.credit_overflow = credit >= NOTIONAL_LIMIT;
    end
    flags.account_rate =
        refilled_level(account, event_record.refill, event_record.account_config.burst) < ONE_TOKEN;
    return flags;
  endfunction

  // Applies one position move and returns the touched way.
  function automatic bit move_position(input lane_t record, input bit sell,
                                       input longint quantity_delta, input longint net_delta,
                                       output int set, output int way);
    bit found;
    bit free_way;
    position_entry_t row;
    find_position(record, set, way, found, free_way);
    if (quantity_delta == 0 && net_delta == 0) return 1'b0;
    if (!found && !free_way) begin
      dropped_reports++;
      return 1'b0;
    end
    row = found ? model_position[set][way] : '0;
    row.account = record.account;
    row.instrument = record.instrument;
    if (sell) row.open_sell = POSITION_WIDTH'(clamp_open(longint'(row.open_sell) + quantity_delta));
    else row.open_buy = POSITION_WIDTH'(clamp_open(longint'(row.open_buy) + quantity_delta));
    row.net   = POSITION_WIDTH'(clamp_net(longint'(row.net) + net_delta));
    row.valid = row.open_sell != 0 || row.open_buy != 0 || row.net != 0;
    if (!row.valid) freed_entries++;
    model_position[set][way] = row;
    return 1'b1;
  endfunction

  // PENDING A2 CHECK
  typedef struct packed {
    logic valid;
    logic figures;
    audit_figures_t expected_figures;
    logic check_account;
    account_state_t expected_account;
    logic check_position;
    position_entry_t expected_position;
  } a2_check_t;

  a2_check_t pending_a2 = '0;

  task automatic check_a2();
    check(audit_valid_a2 == pending_a2.figures, "audit valid at a2");
    if (pending_a2.figures) begin
      check(audit_figures_a2 == pending_a2.expected_figures, $sformatf(
            "audit figures %h, expected %h", audit_figures_a2, pending_a2.expected_figures));
    end
    if (pending_a2.check_account) begin
      check(dut.u_account_state.image_q == pending_a2.expected_account, $sformatf(
            "account post-image %h, expected %h",
            dut.u_account_state.image_q,
            pending_a2.expected_account
            ));
    end
    if (pending_a2.check_position) begin
      check(dut.u_position_table.image_q == pending_a2.expected_position, $sformatf(
            "position post-image %h, expected %h",
            dut.u_position_table.image_q,
            pending_a2.expected_position
            ));
    end
    pending_a2 = '0;
  endtask

  // A1 DECISION
  // Accept follows the flags the way the check evaluator takes them.
  function automatic bit decide_a1(input tb_event_t event_record);
    lane_t record = event_record.record;
    bit checked = record.kind == EVENT_ORDER
        && (record.event_type == ORDER_NEW || record.event_type == ORDER_REPLACE);
    if (checked && !event_record.order_reason) begin
      exposure_flags_t expected_flags = model_flags(event_record);
      check(flags_a1 == expected_flags, $sformatf(
            "flags %b, expected %b (type %0d)", flags_a1, expected_flags, record.event_type));
      for (int bit_index = 0; bit_index < $bits(exposure_flags_t); bit_index++) begin
        if (expected_flags[bit_index]) flag_count[bit_index]++;
      end
    end else if (!checked) begin
      check(flags_a1 == '0, "no flags outside new orders and replaces");
    end
    if (record.kind != EVENT_ORDER) return 1'b1;
    return !event_record.static_reject && !event_record.order_reason && flags_a1 == '0;
  endfunction

  // register reads are combinational from the a1 inputs
  task automatic check_read_a1(input bit present, input tb_event_t event_record);
    lane_t record = event_record.record;
    if (present && record.kind == EVENT_ACCESS && !record.access.write
        && (record.access.table_id == TABLE_POSITION
            || record.access.table_id == TABLE_ACCOUNT_STATE)) begin
      logic [ACCOUNT_STATE_WIDTH-1:0] expected_row;
      expected_row = record.access.table_id == TABLE_POSITION
          ? ACCOUNT_STATE_WIDTH'(model_position[position_set(record)][record.access.way]) :
          model_account[account_index(record)];
      check(read_valid_a1 && read_row_a1 == expected_row, $sformatf(
            "register read of table %0d row %0d way %0d",
            record.access.table_id,
            record.access.row,
            record.access.way
            ));
      access_reads++;
    end else begin
      check(!read_valid_a1, "no register read");
    end
  endtask

  // A1 MODEL UPDATE
  task automatic apply_a1(input tb_event_t event_record, input bit accept);
    lane_t record = event_record.record;
    a2_check_t expected = '0;
    int set;
    int way;
    bit found;
    bit free_way;
    int index = account_index(record);
    bit side_sell = event_record.old_entry.valid ? event_record.old_entry.side
                                                 : record.side == SIDE_SELL;
    position_entry_t position_before;
    account_state_t account_before = model_account[index];
    bit position_moved = 1'b0;
    bit checked = record.kind == EVENT_ORDER
        && (record.event_type == ORDER_NEW || record.event_type == ORDER_REPLACE);
    bit counts = 1'b0;

    find_position(record, set, way, found, free_way);
    position_before = found ? model_position[set][way] : '0;
    if (record.kind == EVENT_ORDER) begin
      if (accept) accepted_orders++;
      else rejected_orders++;
    end

    // model update
    case (record.kind)
      EVENT_ORDER: begin
        counts = 1'b1;
        if (account_known(record) && !record.framing_error && !record.bad_field) begin
          account_state_t row = model_account[index];
          row.bucket_level =
              refilled_level(row, event_record.refill, event_record.account_config.burst);
          if (checked && accept) row.bucket_level -= ONE_TOKEN;
          row.bucket_time = record.tod;
          model_account[index] = row;
          last_account_touch[index] = event_record.window;
        end
        if (accept && checked) begin
          longint quantity_delta = reserved_quantity(
              event_record.new_entry
          ) - reserved_quantity(
              event_record.old_entry
          );
          wide_t notional_delta = reserved_notional(
              event_record.new_entry
          ) - reserved_notional(
              event_record.old_entry
          );
          position_moved = move_position(record, side_sell, quantity_delta, 0, set, way);
          model_account[index].open_notional =
              clamp_notional(wide_t'(model_account[index].open_notional) + notional_delta);
          model_orders[order_key(record)] = event_record.new_entry;
        end else if (accept) begin
          model_orders[order_key(record)] = event_record.new_entry;
        end
      end
      EVENT_REPORT: begin
        counts = 1'b1;
        if (event_record.hit) begin
          longint quantity_delta = reserved_quantity(
              event_record.new_entry
          ) - reserved_quantity(
              event_record.old_entry
          );
          wide_t notional_delta = reserved_notional(
              event_record.new_entry
          ) - reserved_notional(
              event_record.old_entry
          );
          bit fill = record.event_type == REPORT_PARTIAL_FILL
              || record.event_type == REPORT_FULL_FILL;
          longint net_delta = !fill ? 0 : side_sell ? -longint'(record.quantity)
                                                    : longint'(record.quantity);
          account_state_t row = model_account[index];
          position_moved = move_position(record, side_sell, quantity_delta, net_delta, set, way);
          row.open_notional = clamp_notional(wide_t'(row.open_notional) + notional_delta);
          if (fill) begin
            wide_t executed = wide_t'(row.executed_notional)
                + wide_t'(event_record.report_products.executed_notional);
            if (executed >= NOTIONAL_LIMIT) saturated_executed++;
            row.executed_notional = clamp_notional(executed);
          end
          model_account[index] = row;
          last_account_touch[index] = event_record.window;
          model_orders[order_key(record)] = event_record.new_entry;
        end
      end
      EVENT_ACCESS: begin
        if (record.access.write && record.access.table_id == TABLE_POSITION) begin
          model_position[position_set(record)][record.access.way] =
              event_record.write_row[POSITION_ENTRY_WIDTH-1:0];
        end else if (record.access.write && record.access.table_id == TABLE_ACCOUNT_STATE) begin
          model_account[index] = event_record.write_row[ACCOUNT_STATE_WIDTH-1:0];
          last_account_touch[index] = event_record.window;
        end
      end
      default: ;
    endcase

    // expected figures and post-images one cycle later
    if (counts) begin
      position_entry_t position_after = position_moved ? model_position[set][way] : position_before;
      expected.figures = 1'b1;
      expected.expected_figures.credit_before = credit_used(account_before);
      expected.expected_figures.credit_after = credit_used(model_account[index]);
      expected.expected_figures.position_before = worst_case(position_before, side_sell);
      expected.expected_figures.position_after = worst_case(position_after, side_sell);
      expected.check_position = 1'b1;
      expected.expected_position = position_after;
      expected.check_account = account_known(record);
      expected.expected_account = model_account[index];
    end else if (record.kind == EVENT_ACCESS) begin
      if (record.access.table_id == TABLE_POSITION) begin
        expected.check_position = 1'b1;
        expected.expected_position = model_position[position_set(record)][record.access.way];
      end else if (record.access.table_id == TABLE_ACCOUNT_STATE) begin
        expected.check_account = 1'b1;
        expected.expected_account = model_account[index];
      end
    end
    expected.valid = 1'b1;
    pending_a2 = expected;
  endtask

  // SCHEDULE DRIVER
  tb_event_t order_ring[RING];
  tb_event_t report_ring[RING];
  longint tod_base = 64'd1_000_000;

  function automatic logic [$clog2(RING)-1:0] slot_of(input int window);
    return $clog2(RING)'(window);
  endfunction

  function automatic bit ring_has(input bit report, input int window);
    tb_event_t entry = report ? report_ring[slot_of(window)] : order_ring[slot_of(window)];
    return window >= 0 && entry.present && entry.window == window;
  endfunction

  function automatic bit first_is_report(input int window);
    bit order_present = ring_has(1'b0, window);
    bit report_present = ring_has(1'b1, window);
    return report_present && (!order_present || report_ring[slot_of(
        window
    )].record.arrival_phase <= order_ring[slot_of(
        window
    )].record.arrival_phase);
  endfunction

  function automatic int arrangement(input int window);
    bit order_present = ring_has(1'b0, window);
    bit report_present = ring_has(1'b1, window);
    if (order_present && report_present) return first_is_report(window) ? 3 : 2;
    if (report_present) return 1;
    return order_present ? 0 : -1;
  endfunction

  task automatic start_window(input int window);
    int config_window = window - 2;
    int bucket_window = window - 3;
    int apply_window = window - 4;
    logic [$clog2(RING)-1:0] slot = slot_of(window);

    // arrivals
    order_ring[slot]  = NO_EVENT;
    report_ring[slot] = NO_EVENT;
    if (traffic_on && script_order.size() != 0) begin
      order_ring[slot]  = script_order.pop_front();
      report_ring[slot] = script_report.pop_front();
    end
    for (int lane = 0; lane < LANES; lane++) begin
      tb_event_t entry = lane == LANE_ORDER ? order_ring[slot] : report_ring[slot];
      entry.window = window;
      if (!entry.tod_given) begin
        entry.record.tod = TOD_WIDTH'(tod_base
            + (window * PHASES + longint'(entry.record.arrival_phase)) * TOD_STEP);
      end
      if (lane == LANE_ORDER) order_ring[slot] = entry;
      else report_ring[slot] = entry;
    end

    // config rows at W+2
    if (ring_has(1'b0, config_window)) begin
      tb_event_t entry = order_ring[slot_of(config_window)];
      if (account_known(entry.record)) begin
        entry.account_config = account_config[int'(entry.record.account)];
      end
      entry.short_sell_bit =
          short_sell_of(int'(entry.record.instrument)) [entry.account_config.account_class];
      if (!entry.account_config.valid) entry.static_reject = 1'b1;
      order_ring[slot_of(config_window)] = entry;
    end

    // array bucket time at W+3, when no write to that row can still be on its way
    if (ring_has(1'b0, bucket_window)) begin
      tb_event_t entry = order_ring[slot_of(bucket_window)];
      int index = account_index(entry.record);
      if (account_known(entry.record) && last_account_touch[index] <= bucket_window - 4) begin
        check(bucket_time_w3 == model_account[index].bucket_time, "array bucket time at W+3");
        bucket_time_checks++;
      end
    end

    // products and refill at W+4
    if (ring_has(1'b0, apply_window)) begin
      tb_event_t entry = order_ring[slot_of(apply_window)];
      wide_t unit = unit_notional(longint'(entry.record.price), int'(entry.record.instrument));
      logic [TOD_WIDTH-1:0] elapsed;
      wide_t refill;
      entry.order_products.unit_notional = UNIT_NOTIONAL_WIDTH'(unit);
      entry.order_products.notional = NOTIONAL_WIDTH'(unit * wide_t'(entry.record.quantity));
      elapsed = entry.record.tod - model_account[account_index(entry.record)].bucket_time;
      if (entry.record.tod < model_account[account_index(
              entry.record
          )].bucket_time && !elapsed[TOD_WIDTH-1]) begin
        wrap_refills++;
      end
      refill = elapsed[TOD_WIDTH-1] ? 0 : wide_t'(elapsed) * wide_t'(entry.account_config.rate);
      entry.refill = refill > wide_t'(REFILL_MAX) ? REFILL_MAX : (TOKEN_WIDTH + 1)'(refill);
      order_ring[slot_of(apply_window)] = entry;
    end
    if (ring_has(1'b1, apply_window)) begin
      tb_event_t entry = report_ring[slot_of(apply_window)];
      wide_t unit = unit_notional(longint'(entry.record.price), int'(entry.record.instrument));
      entry.report_products.executed_notional = NOTIONAL_WIDTH'(
          unit * wide_t'(entry.record.quantity));
      entry.report_products.live_notional = NOTIONAL_WIDTH'(unit * wide_t'(entry.record.quantity));
      entry.report_products.live_unit_notional = UNIT_NOTIONAL_WIDTH'(unit);
      if (entry.record.event_type != REPORT_PARTIAL_FILL
          && entry.record.event_type != REPORT_FULL_FILL) begin
        entry.report_products.executed_notional = random_row() [NOTIONAL_WIDTH-1:0];
      end
      report_ring[slot_of(apply_window)] = entry;
    end
    if (arrangement(apply_window) >= 0 && arrangement(apply_window - 1) >= 0) begin
      pair_seen[arrangement(apply_window-1)][arrangement(apply_window)]++;
    end
  endtask

  // loop forwarding and dropped-write counts from the design
  task automatic sample_coverage(input int phase);
    if (dut.u_position_table.apply_valid_a0) begin
      for (int way = 0; way < WAYS; way++) begin
        if (dut.u_position_table.newer_hit[way] && dut.u_position_table.history_hit[way]) begin
          position_history_hits++;
        end
      end
      if (dut.u_position_table.pushed_q
          && dut.u_position_table.pushed_set_q == dut.u_position_table.apply_set) begin
        position_bypass_hits++;
      end
      if (dut.u_account_state.bypass_hit) account_bypass_hits++;
      else if (dut.u_account_state.history_hit) account_history_hits++;
    end
    if (phase >= 2 && dut.u_account_state.pending_valid_q[phase%2]
        && dut.u_account_state.query_superseded) begin
      dropped_writes++;
    end
    if (phase >= 2 && dut.u_position_table.pending_valid_q[phase%2]
        && dut.u_position_table.query_superseded) begin
      dropped_writes++;
    end

  endtask

  task automatic drive_cycle();
    int phase = cycle % PHASES;
    int window = cycle / PHASES;
    int apply_window = window - 4;
    bit slot_b = phase >= 2;
    bit report_lane;
    bit present;
    bit accept;
    tb_event_t entry;

    phase_q = PHASE_WIDTH'(phase);
    check_a2();

    // init sequence
    init_active = cycle < INIT_ROWS;
    init_row = INIT_ROW_WIDTH'(cycle);

    if (phase == 0) start_window(window);

    // lane records and rows of later rounds
    order_w1  = ring_has(1'b0, window - 1) ? order_ring[(window-1)%RING].record : LANE_IDLE;
    report_w1 = ring_has(1'b1, window - 1) ? report_ring[(window-1)%RING].record : LANE_IDLE;
    if (ring_has(1'b0, window - 2)) begin
      account_w2 = order_ring[(window-2)%RING].account_config;
      instrument_w2 = random_row() [INSTRUMENT_ROW_WIDTH-1:0];
      instrument_w2.short_sell_restricted =
          short_sell_of(int'(order_ring[(window-2)%RING].record.instrument));
    end else begin
      account_w2 = random_row() [ACCOUNT_ROW_WIDTH-1:0];
      instrument_w2 = random_row() [INSTRUMENT_ROW_WIDTH-1:0];
    end
    order_products_w4 = ring_has(1'b0, apply_window) ? order_ring[
        slot_of(apply_window)].order_products : random_row() [$bits(order_products_t)-1:0];
    refill_w4 = ring_has(1'b0, apply_window) ? order_ring[slot_of(apply_window)].refill :
        random_row() [TOKEN_WIDTH:0];
    report_products_w4 = ring_has(1'b1, apply_window) ? report_ring[
        slot_of(apply_window)].report_products : random_row() [$bits(report_products_t)-1:0];

    // apply sub-slots of window W at W+4
    report_lane = slot_b ? !first_is_report(apply_window) : first_is_report(apply_window);
    present = ring_has(report_lane, apply_window);
    entry = report_lane ? report_ring[slot_of(apply_window)] : order_ring[slot_of(apply_window)];
    if (slot_b && arrangement(apply_window) < 2) present = 1'b0;

    apply_valid_a0  = 1'b0;
    apply_valid_a1  = 1'b0;
    apply_accept_a1 = 1'b0;
    apply_report_a0 = 1'($urandom());
    apply_report_a1 = 1'($urandom());
    apply_event_a0  = random_row() [$bits(lane_t)-1:0];
    apply_event_a1  = random_row() [$bits(lane_t)-1:0];
    otable_hit_a0   = 1'($urandom());
    otable_old_a0   = random_row() [ORDER_ENTRY_WIDTH-1:0];
    otable_new_a0   = random_row() [ORDER_ENTRY_WIDTH-1:0];
    if (present && phase % 2 == 0) begin
      entry = present_entries(entry);
      if (report_lane) report_ring[slot_of(apply_window)] = entry;
      else order_ring[slot_of(apply_window)] = entry;
      apply_valid_a0  = 1'b1;
      apply_report_a0 = report_lane;
      apply_event_a0  = entry.record;
      otable_hit_a0   = entry.hit;
      otable_old_a0   = entry.old_entry;
      otable_new_a0   = entry.new_entry;
      state_write_row = entry.write_row;
    end else if (present) begin
      apply_valid_a1  = 1'b1;
      apply_report_a1 = report_lane;
      apply_event_a1  = entry.record;
      accept          = decide_a1(entry);
      apply_accept_a1 = accept;
    end

    #1;
    check_read_a1(present && phase % 2 == 1, entry);
    sample_coverage(phase);
    if (present && phase % 2 == 1) apply_a1(entry, accept);

    cycle++;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) drive_cycle();
    end
  end

  // SCENARIO HELPERS
  function automatic int instrument_in_set(input int account, input int set, input int skip);
    int found = 0;
    for (int instrument = 1; instrument < INSTRUMENTS; instrument++) begin
      if (int'(position_set_hash(
              ACCOUNT_FIELD_WIDTH'(account), INSTRUMENT_FIELD_WIDTH'(instrument)
          )) == set) begin
        if (found == skip) return instrument;
        found++;
      end
    end
    return 0;
  endfunction

  function automatic position_entry_t model_entry(input int account, input int instrument);
    lane_t record = LANE_IDLE;
    int set;
    int way;
    bit found;
    bit free_way;
    record.account = ACCOUNT_FIELD_WIDTH'(account);
    record.instrument = INSTRUMENT_FIELD_WIDTH'(instrument);
    record.kind = EVENT_ORDER;
    find_position(record, set, way, found, free_way);
    return found ? model_position[set][way] : '0;
  endfunction

  task automatic orders_only(input tb_event_t order_entry);
    add_window(order_entry, NO_EVENT);
  endtask

  task automatic reports_only(input tb_event_t report_entry);
    add_window(NO_EVENT, report_entry);
  endtask

  // BACK-TO-BACK ORDERS, MIDDLE ONE REJECTED
  task automatic scenario_middle_rejected();
    int account = 1;
    int instrument = 10;
    int rejects = rejected_orders;
    set_account(account, 96'd1_000_000, 100, 100, 100, FAST_RATE, 0);
    set_account(2, 96'd1000, 1000, 1000, 100, FAST_RATE, 0);
    set_account(3, 96'd1_000_000, 1000, 1000, 100, FAST_RATE, 0);
    orders_only(new_order(account, instrument, 1'b0, 60, 5, 1));
    orders_only(new_order(account, instrument, 1'b0, 50, 5, 0));
    orders_only(new_order(account, instrument, 1'b0, 40, 5, 2));
    orders_only(new_order(2, instrument, 1'b0, 60, 10, 3));
    orders_only(new_order(2, instrument, 1'b0, 50, 10, 0));
    orders_only(new_order(2, instrument, 1'b0, 40, 10, 1));
    orders_only(new_order(3, instrument, 1'b1, 30, 7, 0));
    orders_only(rejected_statically(new_order(3, instrument, 1'b1, 30, 7, 0)));
    orders_only(new_order(3, instrument, 1'b1, 30, 7, 0));
    drain();
    check(model_entry(account, instrument).open_buy == 100, "long limit reached exactly");
    check(model_account[2].open_notional == 96'd1000, "credit limit reached exactly");
    check(model_entry(3, instrument).open_sell == 60, "static reject leaves no exposure");
    check(rejected_orders - rejects == 3, "three middle orders rejected");
  endtask

  // ADJACENT SUB-SLOTS AND WINDOWS ON ONE ACCOUNT
  longint hot_orders[$];

  function automatic tb_event_t hot_order(input int account, input int instrument, input int phase);
    int choice = pick(0, 9);
    if (hot_orders.size() == 0 || choice < 5) begin
      tb_event_t entry = new_order(
          account, instrument, chance(50), pick(1, 40), pick(1, 50), phase
      );
      hot_orders.push_back(longint'(entry.record.client_order_id));
      if (hot_orders.size() > 12) void'(hot_orders.pop_front());
      return entry;
    end
    if (choice < 7) begin
      return order_event(
          account,
          instrument,
          hot_orders[pick(
              0, hot_orders.size()-1
          )],
          ORDER_CANCEL,
          1'b0,
          0,
          0,
          phase
      );
    end
    return order_event(
        account,
        instrument,
        hot_orders[pick(
            0, hot_orders.size()-1
        )],
        ORDER_REPLACE,
        chance(
            50
        ),
        pick(
            1, 60
        ),
        pick(
            1, 60
        ),
        phase
    );
  endfunction

  function automatic tb_event_t hot_report(input int account, input int instrument,
                                           input int phase);
    int choice = pick(0, 9);
    longint client_order_id = hot_orders.size() == 0 ? 0 : hot_orders[pick(0, hot_orders.size()-1)];
    report_type_e report_type;
    order_type_e request = ORDER_NEW;
    if (choice < 4) report_type = REPORT_PARTIAL_FILL;
    else if (choice < 5) report_type = REPORT_FULL_FILL;
    else if (choice < 7) report_type = REPORT_CANCEL_ACK;
    else if (choice < 8) report_type = REPORT_ACK;
    else report_type = REPORT_REJECT;
    if (report_type == REPORT_ACK || report_type == REPORT_REJECT) begin
      request = order_type_e'(pick(0, 2));
    end
    return report_event(
        account, instrument, client_order_id, report_type, request, pick(0, 30), pick(1, 60), phase
    );
  endfunction

  task automatic hot_window(input int account, input int instrument, input int shape);
    int order_phase = pick(0, 3);
    int report_phase = pick(0, 3);
    case (shape)
      0: orders_only(hot_order(account, instrument, order_phase));
      1: reports_only(hot_report(account, instrument, report_phase));
      2: begin
        order_phase  = pick(0, 2);
        report_phase = pick(order_phase + 1, 3);
        add_window(hot_order(account, instrument, order_phase), hot_report(
                   account, instrument, report_phase));
      end
      default: begin
        report_phase = pick(0, 3);
        order_phase  = pick(report_phase, 3);
        add_window(hot_order(account, instrument, order_phase), hot_report(
                   account, instrument, report_phase));
      end
    endcase
  endtask

  // Executed notional only grows, so it is cleared between batches to keep orders passing.
  task automatic clear_executed(input int account);
    account_state_t row = model_account[account];
    row.executed_notional = '0;
    reports_only(access_event(TABLE_ACCOUNT_STATE, account, 0, 1'b1, ROW_DATA_WIDTH'(row)));
  endtask

  task automatic scenario_adjacent();
    int account = 4;
    int instrument = 30;
    set_account(account, 96'd30_000, 300, 300, 1000, FAST_RATE, 0);
    hot_orders.delete();
    for (int round = 0; round < PAIR_ROUNDS; round++) begin
      for (int first = 0; first < 4; first++) begin
        for (int second = 0; second < 4; second++) begin
          hot_window(account, instrument, first);
          hot_window(account, instrument, second);
          hot_window(account, instrument, pick(0, 3));
        end
      end
      drain();
      clear_executed(account);
    end
    drain();
  endtask

  // LIMITS AT AND ONE PAST
  task automatic scenario_limits();
    int ssr_instrument = 41;
    longint buy_id;
    set_account(6, 96'd1_000_000, 100, 100, 1000, FAST_RATE, 0);
    set_account(7, 96'd1_000_000, 100, 50, 1000, FAST_RATE, 0);
    set_account(8, 96'd1_000_000, 1000, 1000, 1000, FAST_RATE, 2);
    set_account(9, 96'd1000, 1000, 1000, 1000, FAST_RATE, 0);
    short_sell_config[ssr_instrument] = 8'b0000_0100;

    orders_only(new_order(6, 40, 1'b0, 100, 3, 0));
    orders_only(new_order(6, 40, 1'b0, 1, 3, 0));
    orders_only(new_order(7, 40, 1'b1, 50, 3, 1));
    orders_only(new_order(7, 40, 1'b1, 1, 3, 2));
    orders_only(new_order(8, ssr_instrument, 1'b1, 1, 3, 0));
    buy_id = next_client_order_id;
    orders_only(new_order(8, ssr_instrument, 1'b0, 30, 3, 0));
    reports_only(report_event(8, ssr_instrument, buy_id, REPORT_FULL_FILL, ORDER_NEW, 30, 3, 0));
    orders_only(new_order(8, ssr_instrument, 1'b1, 30, 3, 0));
    orders_only(new_order(8, ssr_instrument, 1'b1, 1, 3, 0));
    orders_only(new_order(9, 40, 1'b0, 100, 10, 0));
    orders_only(new_order(9, 40, 1'b0, 1, 1, 3));
    drain();
    check(model_entry(6, 40).open_buy == 100, "buy at the long limit accepted");
    check(model_entry(7, 40).open_sell == 50, "sell at the short limit accepted");
    check(model_entry(8, ssr_instrument).open_sell == 30, "covered sell accepted");
    check(model_account[9].open_notional == 96'd1000, "order at the credit limit accepted");

    // a replace that lowers exposure passes under a lowered limit
    set_account(10, 96'd1_000_000, 200, 200, 1000, FAST_RATE, 0);
    buy_id = next_client_order_id;
    orders_only(new_order(10, 42, 1'b0, 100, 5, 0));
    drain();
    set_account(10, 96'd10, 50, 50, 1000, FAST_RATE, 0);
    orders_only(order_event(10, 42, buy_id, ORDER_REPLACE, 1'b0, 40, 5, 1));
    orders_only(order_event(10, 42, buy_id, ORDER_REPLACE, 1'b0, 30, 5, 1));
    reports_only(report_event(10, 42, buy_id, REPORT_ACK, ORDER_REPLACE, 40, 5, 0));
    drain();
    check(model_entry(10, 42).open_buy == 40, "lowering replace accepted and acknowledged");

    // a new order of zero notional is still checked against credit used above the limit
    orders_only(new_order(10, 43, 1'b0, 1, 0, 2));
    drain();
    check(model_entry(10, 43).valid == 1'b0, "zero-notional order over the credit limit rejected");
  endtask

  // 96-BIT SATURATION AND OVERFLOW
  task automatic scenario_wide();
    account_state_t row = '0;
    longint first_id;
    set_account(11, NOTIONAL_MAX, 1000, 1000, 1000, FAST_RATE, 0);
    row.executed_notional = NOTIONAL_WIDTH'(NOTIONAL_LIMIT - 1999);
    row.bucket_level = TOKEN_WIDTH'(ONE_TOKEN) * 5;
    row.bucket_time = TOD_WIDTH'(tod_base);
    reports_only(access_event(TABLE_ACCOUNT_STATE, 11, 0, 1'b1, ROW_DATA_WIDTH'(row)));
    first_id = next_client_order_id;
    orders_only(new_order(11, 50, 1'b0, 2, 999, 0));
    orders_only(new_order(11, 50, 1'b0, 1, 1, 2));
    add_window(new_order(11, 50, 1'b0, 1, 2, 3), report_event(
               11, 50, first_id, REPORT_PARTIAL_FILL, ORDER_NEW, 1, 2000, 3));
    reports_only(access_event(TABLE_ACCOUNT_STATE, 11, 0, 1'b0, '0));

    // the largest notionals, summed past 96 bits
    set_account(12, NOTIONAL_MAX, 48'd1 << 40, 1000, 1000, FAST_RATE, 0);
    multiplier_config[51] = '1;
    orders_only(with_price(new_order(12, 51, 1'b0, 32'hFFFF_FFFF, 0, 0), PRICE_MAX));
    orders_only(with_price(new_order(12, 51, 1'b0, 32'hFFFF_FFFF, 0, 1), PRICE_MIN));
    orders_only(with_price(new_order(12, 51, 1'b0, 32'hFFFF_FFFF, 0, 2), PRICE_MAX));
    drain();
    check(model_account[11].executed_notional == NOTIONAL_MAX, "executed notional saturates");
    check(model_account[11].open_notional == 96'd999, "overflowing orders rejected");
  endtask

  // FULL POSITION SET
  task automatic scenario_full_set();
    int account = 13;
    int set = 5;
    int instrument[5];
    longint first_id;
    int full_before;
    set_account(account, 96'd1_000_000, 1000, 1000, 1000, FAST_RATE, 0);
    for (int index = 0; index < 5; index++) begin
      instrument[index] = instrument_in_set(account, set, index);
    end
    first_id = next_client_order_id;
    for (int index = 0; index < 4; index++) begin
      orders_only(new_order(account, instrument[index], 1'b0, 10, 2, index % 4));
    end
    full_before = flag_count[0];
    orders_only(new_order(account, instrument[4], 1'b0, 10, 2, 0));
    orders_only(new_order(account, instrument[1], 1'b0, 5, 2, 1));
    drain();
    check(flag_count[0] == full_before + 1, "fifth key in a full set rejected");
    orders_only(order_event(account, instrument[0], first_id, ORDER_CANCEL, 1'b0, 0, 0, 0));
    add_window(new_order(account, instrument[4], 1'b0, 10, 2, 3), report_event(
               account, instrument[0], first_id, REPORT_CANCEL_ACK, ORDER_CANCEL, 0, 0, 1));
    drain();
    check(model_entry(account, instrument[4]).open_buy == 10, "freed way taken by a new key");
    check(model_entry(account, instrument[0]).valid == 1'b0, "released entry freed");
  endtask

  // FILLS
  task automatic scenario_fills();
    int account = 14;
    int instrument = 60;
    longint buy_id;
    longint sell_id;
    longint small_id;
    set_account(account, 96'd10_000_000, 1000, 1000, 1000, FAST_RATE, 0);
    buy_id = next_client_order_id;
    orders_only(new_order(account, instrument, 1'b0, 100, 20, 0));
    reports_only(report_event(account, instrument, buy_id, REPORT_PARTIAL_FILL, ORDER_NEW, 30, 21, 0
                 ));
    orders_only(order_event(account, instrument, buy_id, ORDER_REPLACE, 1'b0, 120, 22, 0));
    reports_only(report_event(account, instrument, buy_id, REPORT_PARTIAL_FILL, ORDER_NEW, 50, 22, 1
                 ));
    reports_only(report_event(account, instrument, buy_id, REPORT_ACK, ORDER_REPLACE, 70, 22, 2));
    reports_only(report_event(account, instrument, buy_id, REPORT_FULL_FILL, ORDER_NEW, 70, 22, 3));
    sell_id = next_client_order_id;
    orders_only(new_order(account, instrument, 1'b1, 150, 20, 0));
    reports_only(report_event(
                 account, instrument, sell_id, REPORT_PARTIAL_FILL, ORDER_NEW, 100, 19, 0));
    reports_only(report_event(account, instrument, sell_id, REPORT_FULL_FILL, ORDER_NEW, 50, 19, 0
                 ));
    small_id = next_client_order_id;
    orders_only(new_order(account, instrument + 1, 1'b0, 10, 4, 0));
    reports_only(report_event(
                 account, instrument + 1, small_id, REPORT_FULL_FILL, ORDER_NEW, 15, 4, 0));
    drain();
    check(model_entry(account, instrument).valid == 1'b0, "flat position freed");
    check(model_entry(account, instrument + 1).net == 15, "overfill moves net by the fill");
  endtask

  // TOKEN BUCKET BOUNDARIES AND TIME-OF-DAY WRAP
  task automatic scenario_bucket();
    int account = 15;
    longint start = 64'd50_000_000;
    int rate_before = flag_count[6];
    set_account(account, 96'd10_000_000, 1000, 1000, 2, TOKEN_PER_1024_NS, 0);
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start + 1023));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start + 1024));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start + 1024 + 2048));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start + 1024 + 2048));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start + 1024 + 2048));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), start + 1024 + 4097));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), -64'sd512));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), -64'sd512));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), 64'd512));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), 64'd100));
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), 64'd1636));
    for (int gap = 0; gap < 6; gap++) orders_only(NO_EVENT);
    orders_only(with_tod(new_order(account, 70, 1'b0, 1, 1, 0), 64'd1636));
    orders_only(malformed(with_tod(new_order(account, 70, 1'b0, 1, 1, 2), 64'd9000), 1'b1));
    orders_only(malformed(with_tod(new_order(account, 70, 1'b0, 1, 1, 1), 64'd9100), 1'b0));
    drain();
    check(flag_count[6] - rate_before == 5, "rate rejects at the exact boundaries");
    check(model_account[account].bucket_time == 64'd1636, "bucket time follows the last order");
  endtask

  // REGISTER ACCESSES NEXT TO ORDERS
  task automatic scenario_access();
    int account = 16;
    int instrument = 80;
    int set = int'(position_set_hash(
        ACCOUNT_FIELD_WIDTH'(account), INSTRUMENT_FIELD_WIDTH'(instrument + 1)
    ));
    account_state_t row = '0;
    position_entry_t entry = '0;
    set_account(account, 96'd5000, 100, 100, 1000, FAST_RATE, 0);
    row.open_notional = 96'd4000;
    row.bucket_level = TOKEN_WIDTH'(ONE_TOKEN) * 3;
    entry.valid = 1'b1;
    entry.account = ACCOUNT_FIELD_WIDTH'(account);
    entry.instrument = INSTRUMENT_FIELD_WIDTH'(instrument + 1);
    entry.open_buy = 48'd90;
    add_window(new_order(account, instrument, 1'b0, 5, 10, 0), access_event(
               TABLE_ACCOUNT_STATE, account, 0, 1'b1, ROW_DATA_WIDTH'(row)));
    add_window(new_order(account, instrument, 1'b0, 5, 10, 3), access_event(
               TABLE_ACCOUNT_STATE, account, 0, 1'b0, '0));
    add_window(new_order(account, instrument + 1, 1'b0, 10, 10, 3), access_event(
               TABLE_POSITION, set, 3, 1'b1, ROW_DATA_WIDTH'(entry)));
    add_window(new_order(account, instrument + 1, 1'b0, 10, 10, 1), access_event(
               TABLE_POSITION, set, 3, 1'b0, '0));
    add_window(new_order(account, instrument, 1'b0, 20, 10, 3), access_event(
               TABLE_ACCOUNT_STATE, account, 0, 1'b0, '0));
    reports_only(access_event(TABLE_POSITION, set, 3, 1'b0, '0));
    reports_only(access_event(TABLE_ACCOUNT_STATE, account, 0, 1'b0, '0));
    drain();
    check(model_entry(account, instrument + 1).open_buy == 100,
          "order sees the entry written by a register access");
  endtask

  // RANDOM TRAFFIC ON A FEW ACCOUNTS AND COLLIDING SETS
  task automatic scenario_random();
    int accounts[3] = '{20, 21, 36};
    int instruments[6];
    for (int index = 0; index < 3; index++) begin
      set_account(accounts[index], 96'd400_000, 2000, 2000, 8, FAST_RATE >> (2 + 3 * index),
                  ACCOUNT_CLASS_WIDTH'(index));
    end
    for (int index = 0; index < 6; index++) begin
      instruments[index] = instrument_in_set(20, index < 4 ? 3 : index, 0);
    end
    short_sell_config[instruments[2]] = 8'b0000_0010;
    multiplier_config[instruments[3]] = 3;
    hot_orders.delete();
    for (int chunk = 0; chunk < RANDOM_CHUNKS; chunk++) begin
      for (int window = 0; window < RANDOM_WINDOWS / RANDOM_CHUNKS; window++) begin
        int account = accounts[pick(0, 2)];
        int instrument = instruments[pick(0, 5)];
        int shape = pick(0, 9);
        if (shape == 9) begin
          bit position_table = chance(50);
          add_window(chance(50) ? hot_order(account, instrument, pick(0, 3)) : NO_EVENT,
                     access_event(
                     position_table ? TABLE_POSITION : TABLE_ACCOUNT_STATE,
                     position_table ? pick(
                         0, POSITION_SETS - 1
                     ) : account,
                     pick(
                         0, WAYS - 1
                     ),
                     1'b0,
                     '0
                     ));
        end else begin
          hot_window(account, instrument, shape % 4);
          if (chance(10) && script_order[$].present) begin
            script_order[$] = rejected_statically(script_order[$]);
          end else if (chance(3) && script_order[$].present) begin
            script_order[$] = malformed(script_order[$], chance(50));
          end
        end
      end
      drain();
      for (int index = 0; index < 3; index++) clear_executed(accounts[index]);
    end
    drain();
  endtask

  // HISTORY FLUSH AND FULL READ-BACK
  task automatic scenario_sweep();
    for (int write = 0; write < FLUSH_WRITES; write++) begin
      reports_only(access_event(TABLE_POSITION, 0, 0, 1'b1, ROW_DATA_WIDTH'(model_position[0][0])));
    end
    for (int write = 0; write < FLUSH_WRITES; write++) begin
      reports_only(access_event(TABLE_ACCOUNT_STATE, 0, 0, 1'b1, ROW_DATA_WIDTH'(model_account[0])
                   ));
    end
    drain();
    for (int set = 0; set < POSITION_SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        reports_only(access_event(TABLE_POSITION, set, way, 1'b0, '0));
      end
    end
    for (int account = 0; account < ACCOUNTS; account++) begin
      reports_only(access_event(TABLE_ACCOUNT_STATE, account, 0, 1'b0, '0));
    end
    drain();
  endtask

  int reported_accepts = 0;
  int reported_rejects = 0;

  task automatic report_progress(input string name);
    $display("%-20s orders %5d accepted %5d rejected, flags %p, %0d failed so far", name,
             accepted_orders - reported_accepts, rejected_orders - reported_rejects, flag_count,
             failed);
    reported_accepts = accepted_orders;
    reported_rejects = rejected_orders;
  endtask

  // verilator lint_on UNUSEDSIGNAL

  // MAIN
  initial begin
    for (int account = 0; account < ACCOUNTS; account++) begin
      model_account[account] = '0;
      last_account_touch[account] = -100;
      set_account(account, 96'd1_000_000_000, 100_000, 100_000, 100, FAST_RATE, 0);
    end
    for (int set = 0; set < POSITION_SETS; set++) begin
      for (int way = 0; way < WAYS; way++) model_position[set][way] = '0;
    end
    for (int bit_index = 0; bit_index < $bits(exposure_flags_t); bit_index++) begin
      flag_count[bit_index] = 0;
    end
    for (int first = 0; first < 4; first++) begin
      for (int second = 0; second < 4; second++) pair_seen[first][second] = 0;
    end

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < INIT_ROWS + PHASES) @(negedge clk);
    traffic_on = 1'b1;

    scenario_middle_rejected();
    report_progress("middle rejected");
    scenario_adjacent();
    report_progress("adjacent sub-slots");
    scenario_limits();
    report_progress("limits");
    scenario_wide();
    report_progress("96-bit");
    scenario_full_set();
    report_progress("full set");
    scenario_fills();
    report_progress("fills");
    scenario_bucket();
    report_progress("bucket");
    scenario_access();
    report_progress("register access");
    scenario_random();
    report_progress("random");
    scenario_sweep();
    report_progress("read-back");

    // coverage of the cases the scenarios are for
    for (int bit_index = 0; bit_index < $bits(exposure_flags_t); bit_index++) begin
      check(flag_count[bit_index] > 0, $sformatf("flag %0d raised", bit_index));
    end
    for (int first = 0; first < 4; first++) begin
      for (int second = 0; second < 4; second++) begin
        check(pair_seen[first][second] > 0, $sformatf("window pair %0d then %0d", first, second));
      end
    end
    check(saturated_executed > 0, "executed notional saturated");
    check(freed_entries > 0, "position entries freed");
    check(wrap_refills > 0, "refill across the time-of-day wrap");
    check(bucket_time_checks > 0, "array bucket times checked");
    check(position_bypass_hits > 0 && account_bypass_hits > 0, "bypass used");
    check(position_history_hits > 0 && account_history_hits > 0, "history used");
    check(dropped_writes > 0, "superseded writes dropped");
    check(access_reads > 0, "register reads checked");

    $display("orders %0d accepted, %0d rejected; bypass %0d/%0d, history %0d/%0d, dropped %0d",
             accepted_orders, rejected_orders, position_bypass_hits, account_bypass_hits,
             position_history_hits, account_history_hits, dropped_writes);
    $display("exposure: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "exposure unit test failed");
    $finish;
  end

endmodule
