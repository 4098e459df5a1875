module erd_order_table_tb;
  import erd_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int TIMEOUT_CYCLES = 200_000;
  localparam int DRAIN_WINDOWS = 8;
  localparam int RANDOM_WINDOWS = 3000;
  localparam int PERCENT = 100;
  localparam int STATIC_REJECT_PERCENT = 15;
  localparam int PLAN_ROUNDS = 5;  // lane records W+1 to W+5

  // KEY POOL
  localparam int POOL_SETS = 3;
  localparam int POOL_KEYS_PER_SET = 6;
  localparam int POOL_KEYS = POOL_SETS * POOL_KEYS_PER_SET;
  localparam int POOL_INDEX_WIDTH = $clog2(POOL_KEYS);
  localparam logic [OPEN_SET_WIDTH-1:0] POOL_SET[POOL_SETS] = '{4'd3, 4'd9, 4'd14};
  localparam logic [ACCOUNT_FIELD_WIDTH-1:0] HOME_ACCOUNT[2] = '{16'd10, 16'd11};
  localparam logic [INSTRUMENT_FIELD_WIDTH-1:0] HOME_INSTRUMENT[2] = '{16'd7, 16'd8};
  localparam logic [ACCOUNT_FIELD_WIDTH-1:0] KILLED_ACCOUNT = 16'd11;
  localparam logic [SESSION_FIELD_WIDTH-1:0] OUT_OF_RANGE_SESSION = 8'd40;

  logic clk;
  logic rst_n;
  int   passed = 0;
  int   failed = 0;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PERIOD) clk = ~clk;
  end

  // RESULTS
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %0t %s", $time, what);
    end
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(PERCENT - 1)) < percent;
  endfunction

  // EXPECTED RESULTS OF ONE WINDOW
  typedef struct {
    bit order_valid;
    order_flags_t flags;
    bit accept;
    bit order_applies;
    bit order_sell;
    bit order_terms;  // a matched replace whose reservation is checked
    bit order_before_known;  // the reservation just before the order is in the descriptor
    logic [QUANTITY_WIDTH-1:0] order_quantity_before;
    logic [QUANTITY_WIDTH-1:0] order_quantity_after;
    logic [NOTIONAL_WIDTH-1:0] order_notional_before;
    logic [NOTIONAL_WIDTH-1:0] order_notional_after;
    bit same_entry;
    bit report_valid;
    bit report_hit;
    bit report_sell;
    bit overfill;
    bit rewalk;
    logic [QUANTITY_WIDTH-1:0] report_quantity_before;
    logic [QUANTITY_WIDTH-1:0] report_quantity_after;
    logic [NOTIONAL_WIDTH-1:0] report_notional_before;
    logic [NOTIONAL_WIDTH-1:0] report_notional_after;
    bit fill_release;
    logic [NOTIONAL_SUM_WIDTH-1:0] release_product;
    bit visit;
    bit mark;
    order_entry_t marked;
    logic [VISIT_LEFT_WIDTH-1:0] left;
    bit read;
    order_entry_t read_row;
  } expect_t;

  // WINDOW PLAN
  typedef struct {
    lane_t order;
    lane_t report;
    bit static_ok;
    bit visit_unheld;  // the visit's choice has no row at L0, so it marks nothing
    order_products_t order_products;
    report_products_t report_products;
    logic [TABLE_DATA_WORDS*32-1:0] write_row;
    expect_t expected;
  } plan_t;

  function automatic plan_t idle_plan();
    plan_t plan;
    plan.order = LANE_IDLE;
    plan.report = LANE_IDLE;
    plan.static_ok = 1'b1;
    plan.visit_unheld = 1'b0;
    plan.order_products = '0;
    plan.report_products = '0;
    plan.write_row = '0;
    plan.expected = '{default: '0};
    plan.expected.flags = '0;
    plan.expected.marked = '0;
    plan.expected.read_row = '0;
    return plan;
  endfunction

  // PRODUCTS
  function automatic logic [MULTIPLIER_WIDTH-1:0] multiplier_of(
      input logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument);
    return MULTIPLIER_WIDTH'(instrument) * 24'd3 + 24'd5;
  endfunction

  function automatic logic [UNIT_NOTIONAL_WIDTH-1:0] unit_of(
      input logic signed [PRICE_WIDTH-1:0] price,
      input logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument);
    logic [PRICE_WIDTH-1:0] magnitude;
    magnitude = price < 0 ? PRICE_WIDTH'(-price) : PRICE_WIDTH'(price);
    return UNIT_NOTIONAL_WIDTH'(magnitude) * UNIT_NOTIONAL_WIDTH'(multiplier_of(instrument));
  endfunction

  function automatic void add_products(ref plan_t plan);
    logic [UNIT_NOTIONAL_WIDTH-1:0] unit;
    unit = unit_of(plan.order.price, plan.order.instrument);
    plan.order_products.unit_notional = unit;
    plan.order_products.notional = NOTIONAL_WIDTH'(plan.order.quantity) * NOTIONAL_WIDTH'(unit);
    unit = unit_of(plan.report.price, plan.report.instrument);
    plan.report_products.live_unit_notional = unit;
    plan.report_products.live_notional = NOTIONAL_WIDTH'(plan.report.quantity) * NOTIONAL_WIDTH'(unit);
    plan.report_products.executed_notional = plan.report_products.live_notional;
  endfunction

  // EVENT BUILDERS
  typedef struct {
    logic [SESSION_FIELD_WIDTH-1:0] session;
    logic [COID_WIDTH-1:0] client_order_id;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
  } key_t;

  function automatic lane_t order_event(
      input key_t key, input order_type_e order_type, input side_e side,
      input logic signed [PRICE_WIDTH-1:0] price, input logic [QUANTITY_WIDTH-1:0] quantity,
      input logic [PHASE_WIDTH-1:0] arrival_phase);
    lane_t lane = LANE_IDLE;
    lane.kind = EVENT_ORDER;
    lane.event_type = order_type;
    lane.side = side;
    lane.session = key.session;
    lane.client_order_id = key.client_order_id;
    lane.account = key.account;
    lane.instrument = key.instrument;
    lane.price = price;
    lane.quantity = quantity;
    lane.arrival_phase = arrival_phase;
    return lane;
  endfunction

  function automatic lane_t report_event(
      input key_t key, input report_type_e report_type, input order_type_e request,
      input logic signed [PRICE_WIDTH-1:0] price, input logic [QUANTITY_WIDTH-1:0] quantity,
      input logic [PHASE_WIDTH-1:0] arrival_phase);
    lane_t lane = LANE_IDLE;
    lane.kind = EVENT_REPORT;
    lane.event_type = report_type;
    lane.request = request;
    lane.session = key.session;
    lane.client_order_id = key.client_order_id;
    lane.account = key.account;
    lane.instrument = key.instrument;
    lane.price = price;
    lane.quantity = quantity;
    lane.arrival_phase = arrival_phase;
    return lane;
  endfunction

  function automatic lane_t visit_event(input logic [OPEN_SET_WIDTH-1:0] set);
    lane_t lane = LANE_IDLE;
    lane.kind = EVENT_VISIT;
    lane.access.row = 24'(set);
    lane.arrival_phase = PHASE_WIDTH'(PHASES - 1);
    return lane;
  endfunction

  function automatic lane_t access_event(input logic [OPEN_SET_WIDTH-1:0] set,
                                         input logic [WAY_WIDTH-1:0] way, input bit write,
                                         input table_e table_id);
    lane_t lane = LANE_IDLE;
    lane.kind = EVENT_ACCESS;
    lane.access.row = 24'(set);
    lane.access.way = way;
    lane.access.write = write;
    lane.access.table_id = table_id;
    lane.arrival_phase = PHASE_WIDTH'(PHASES - 1);
    return lane;
  endfunction

  // REFERENCE MODEL
  // Entries by (set, way). The events of a window apply one at a time in round order when the
  // window is sent, so each prediction travels with its plan.
  order_entry_t model_table[int];

  function automatic int slot_key(input int set, input int way);
    return set * WAYS + way;
  endfunction

  function automatic order_entry_t model_row(input int set, input int way);
    return model_table.exists(slot_key(set, way)) ? model_table[slot_key(set, way)] : '0;
  endfunction

  // Model helpers read only the fields they name.
  // verilator lint_off UNUSEDSIGNAL
  function automatic bit same_key(input order_entry_t entry, input lane_t event_lane);
    return entry.valid && event_lane.session < SESSION_FIELD_WIDTH'(SESSIONS)
        && entry.session == event_lane.session[SESSION_INDEX_WIDTH-1:0]
        && entry.client_order_id == event_lane.client_order_id;
  endfunction

  function automatic int event_set(input lane_t event_lane);
    if (event_lane.kind == EVENT_VISIT || event_lane.kind == EVENT_ACCESS) begin
      return int'(event_lane.access.row[OPEN_SET_WIDTH-1:0]);
    end
    return int'(open_set_hash(
        event_lane.session[SESSION_INDEX_WIDTH-1:0], event_lane.client_order_id
    ));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reservation of an entry: the larger of live and requested terms while a replace is pending.
  function automatic logic [QUANTITY_WIDTH-1:0] reserved_quantity(input order_entry_t entry);
    if (entry.replace_pending && entry.requested.leaves > entry.live.leaves) begin
      return entry.requested.leaves;
    end
    return entry.live.leaves;
  endfunction

  function automatic logic [NOTIONAL_WIDTH-1:0] reserved_notional(input order_entry_t entry);
    if (entry.replace_pending && entry.requested.open_notional > entry.live.open_notional) begin
      return entry.requested.open_notional;
    end
    return entry.live.open_notional;
  endfunction

  // ORDER
  task automatic model_order(input lane_t order_lane, input plan_t plan, inout expect_t result,
                             input bit report_came_first, input int report_set,
                             input int report_way);
    int set;
    int key_way;
    int free_way;
    bit matched;
    order_entry_t entry;

    set = event_set(order_lane);
    key_way = -1;
    free_way = -1;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (same_key(model_row(set, way), order_lane)) key_way = way;
      if (!model_row(set, way).valid) free_way = way;
    end
    entry = key_way >= 0 ? model_row(set, key_way) : '0;
    matched = key_way >= 0 && entry.account == order_lane.account
        && entry.instrument == order_lane.instrument;

    result.order_valid = 1'b1;
    result.flags = '0;
    result.order_sell = order_lane.side == SIDE_SELL;
    // The order takes over the report's starting point only as a replace of the very entry the
    // report hit, whatever the report did to it.
    result.same_entry = report_came_first && order_lane.event_type == ORDER_REPLACE
        && result.report_hit && report_set == set && report_way >= 0
        && order_lane.session < SESSION_FIELD_WIDTH'(SESSIONS)
        && order_lane.session == plan.report.session
        && order_lane.client_order_id == plan.report.client_order_id;
    case (order_lane.event_type)
      ORDER_NEW: begin
        result.flags.duplicate = key_way >= 0;
        result.flags.set_full = free_way < 0;
        result.order_applies = 1'b1;
        result.order_terms = 1'b1;
        result.order_before_known = 1'b1;
        result.order_quantity_before = '0;
        result.order_notional_before = '0;
        result.order_quantity_after = order_lane.quantity;
        result.order_notional_after = plan.order_products.notional;
      end
      ORDER_CANCEL, ORDER_REPLACE: begin
        bit is_replace = order_lane.event_type == ORDER_REPLACE;
        result.flags.unknown_order = !matched;
        result.flags.cancel_pending = matched && entry.cancel_pending;
        result.flags.replace_pending = is_replace && matched && entry.replace_pending;
        result.order_applies = matched;
        if (matched) result.order_sell = entry.side;
        result.order_terms = is_replace && matched && !entry.replace_pending;
        result.order_before_known = !result.same_entry;
        result.order_quantity_before = entry.live.leaves;
        result.order_notional_before = entry.live.open_notional;
        result.order_quantity_after = order_lane.quantity > entry.live.leaves
            ? order_lane.quantity : entry.live.leaves;
        result.order_notional_after = plan.order_products.notional > entry.live.open_notional
            ? plan.order_products.notional : entry.live.open_notional;
      end
      default: ;
    endcase
    result.accept = plan.static_ok && result.flags == '0;

    if (result.accept) begin
      if (order_lane.event_type == ORDER_NEW) begin
        order_entry_t inserted = '0;
        inserted.valid = 1'b1;
        inserted.session = order_lane.session[SESSION_INDEX_WIDTH-1:0];
        inserted.client_order_id = order_lane.client_order_id;
        inserted.account = order_lane.account;
        inserted.instrument = order_lane.instrument;
        inserted.side = order_lane.side == SIDE_SELL;
        inserted.live.price = order_lane.price;
        inserted.live.leaves = order_lane.quantity;
        inserted.live.unit_notional = plan.order_products.unit_notional;
        inserted.live.open_notional = plan.order_products.notional;
        model_table[slot_key(set, free_way)] = inserted;
      end else if (order_lane.event_type == ORDER_CANCEL) begin
        entry.cancel_pending = 1'b1;
        model_table[slot_key(set, key_way)] = entry;
      end else begin
        entry.replace_pending = 1'b1;
        entry.requested.leaves = order_lane.quantity;
        entry.requested.open_notional = plan.order_products.notional;
        model_table[slot_key(set, key_way)] = entry;
      end
    end
  endtask

  // REPORT
  task automatic model_report(input lane_t report_lane, input plan_t plan, inout expect_t result,
                              output int set, output int hit_way);
    int key_way;
    order_entry_t entry;
    order_entry_t after;
    bit close;
    logic [QUANTITY_WIDTH-1:0] fill;

    set = event_set(report_lane);
    key_way = -1;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (same_key(model_row(set, way), report_lane)) key_way = way;
    end
    hit_way = key_way;
    entry = key_way >= 0 ? model_row(set, key_way) : '0;
    result.report_valid = 1'b1;
    result.report_hit = key_way >= 0 && entry.account == report_lane.account
        && entry.instrument == report_lane.instrument && !report_lane.framing_error
        && !report_lane.bad_field;
    if (!result.report_hit) return;

    fill = report_lane.quantity;
    after = entry;
    close = 1'b0;
    result.report_sell = entry.side;
    result.report_quantity_before = reserved_quantity(entry);
    result.report_notional_before = reserved_notional(entry);
    case (report_lane.event_type)
      REPORT_ACK, REPORT_REJECT: begin
        if (report_lane.request == ORDER_REPLACE) begin
          after.live.price = report_lane.price;
          after.live.leaves = report_lane.quantity;
          after.live.unit_notional = plan.report_products.live_unit_notional;
          after.live.open_notional = plan.report_products.live_notional;
          after.replace_pending = 1'b0;
          after.requested = '0;
          close = report_lane.quantity == '0;
        end else if (report_lane.request == ORDER_NEW) begin
          if (report_lane.event_type == REPORT_ACK) after.acknowledged = 1'b1;
          else close = 1'b1;
        end else if (report_lane.event_type == REPORT_REJECT) begin
          after.cancel_pending = 1'b0;
          after.cancel_requested = 1'b0;
          result.rewalk = 1'b1;
        end
      end
      REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
        result.overfill = fill > entry.live.leaves;
        result.fill_release = 1'b1;
        result.release_product = NOTIONAL_SUM_WIDTH'(fill) * NOTIONAL_SUM_WIDTH'(
            entry.live.unit_notional);
        if (fill >= entry.live.leaves) begin
          after.live.leaves = '0;
          after.live.open_notional = '0;
        end else begin
          after.live.leaves = entry.live.leaves - fill;
          after.live.open_notional = entry.live.open_notional
              - NOTIONAL_WIDTH'(fill) * NOTIONAL_WIDTH'(entry.live.unit_notional);
        end
        close = after.live.leaves == '0 && !after.replace_pending;
      end
      default: close = 1'b1;
    endcase
    if (close) after = '0;
    result.report_quantity_after = close ? '0 : reserved_quantity(after);
    result.report_notional_after = close ? '0 : reserved_notional(after);
    model_table[slot_key(set, key_way)] = after;
  endtask

  // VISIT AND ACCESS
  task automatic model_visit(input lane_t visit_lane, input bit unheld, inout expect_t result);
    int set = event_set(visit_lane);
    result.visit = 1'b1;
    if (unheld || visit_lane.visit_generation != kill_otable_visit_generation_q) return;
    for (int way = 0; way < WAYS; way++) begin
      order_entry_t candidate = model_row(set, way);
      bit scope_killed = kill_all_global_q || kill_all_session_q[candidate.session]
          || (int'(candidate.account) < ACCOUNTS && kill_all_account_q[int'(candidate.account)]);
      if (!result.mark && candidate.valid && !candidate.cancel_requested
          && !candidate.cancel_pending && scope_killed) begin
        result.mark = 1'b1;
        candidate.cancel_requested = 1'b1;
        candidate.cancel_pending = 1'b1;
        result.marked = candidate;
        model_table[slot_key(set, way)] = candidate;
      end
    end
  endtask

  task automatic model_access(input lane_t access_lane, input plan_t plan, inout expect_t result);
    int set = event_set(access_lane);
    if (access_lane.access.table_id != TABLE_OPEN_ORDER) return;
    if (access_lane.access.write) begin
      model_table[slot_key(set, int'(access_lane.access.way))] =
          plan.write_row[ORDER_ENTRY_WIDTH-1:0];
    end else begin
      result.read = 1'b1;
      result.read_row = model_row(set, int'(access_lane.access.way));
    end
  endtask

  // ONE WINDOW
  // The earlier arrival applies first, the report lane on a tie.
  task automatic model_window(inout plan_t plan);
    expect_t result;
    bit report_came_first;
    int report_set;
    int report_way;
    result = '{default: '0};
    result.flags = '0;
    result.marked = '0;
    result.read_row = '0;
    report_set = -1;
    report_way = -1;
    report_came_first = report_goes_first(plan.order.kind, plan.order.arrival_phase,
                                          plan.report.kind, plan.report.arrival_phase);

    if (report_came_first) begin
      if (plan.report.kind == EVENT_REPORT) begin
        model_report(plan.report, plan, result, report_set, report_way);
      end
      if (plan.report.kind == EVENT_VISIT) model_visit(plan.report, plan.visit_unheld, result);
      if (plan.report.kind == EVENT_ACCESS) model_access(plan.report, plan, result);
    end
    if (plan.order.kind == EVENT_ORDER) begin
      model_order(plan.order, plan, result, report_came_first, report_set, report_way);
    end
    if (!report_came_first) begin
      if (plan.report.kind == EVENT_REPORT) begin
        model_report(plan.report, plan, result, report_set, report_way);
      end
      if (plan.report.kind == EVENT_VISIT) model_visit(plan.report, plan.visit_unheld, result);
      if (plan.report.kind == EVENT_ACCESS) model_access(plan.report, plan, result);
    end
    if (plan.report.kind == EVENT_VISIT
        && plan.report.visit_generation == kill_otable_visit_generation_q) begin
      result.left = model_left(event_set(plan.report));
    end
    plan.expected = result;
  endtask

  // Markable entries of a set after the window, which a visit reports back to the walker.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [VISIT_LEFT_WIDTH-1:0] model_left(input int set);
    logic [VISIT_LEFT_WIDTH-1:0] count = '0;
    for (int way = 0; way < WAYS; way++) begin
      order_entry_t candidate = model_row(set, way);
      bit scope_killed = kill_all_global_q || kill_all_session_q[candidate.session]
          || (int'(candidate.account) < ACCOUNTS && kill_all_account_q[int'(candidate.account)]);
      if (candidate.valid && !candidate.cancel_requested && !candidate.cancel_pending
          && scope_killed)
        count++;
    end
    return count;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // SCHEDULE DRIVER
  // Plays the lane registers of the ingress unit and the decision of the check evaluator.
  plan_t plan_queue[$];
  plan_t plan_w[1:PLAN_ROUNDS];
  logic [PHASE_WIDTH-1:0] phase_q;
  logic regs_all_init_active_q;
  logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      regs_all_init_active_q <= 1'b1;
      regs_all_init_row_q <= '0;
      for (int round = 1; round <= PLAN_ROUNDS; round++) plan_w[round] <= idle_plan();
    end else begin
      phase_q <= phase_q + 1'b1;
      if (regs_all_init_active_q) begin
        regs_all_init_row_q <= regs_all_init_row_q + 1'b1;
        if (regs_all_init_row_q == INIT_ROW_WIDTH'(INIT_ROWS - 1)) regs_all_init_active_q <= 1'b0;
      end
      if (phase_q == PHASE_WIDTH'(PHASES - 1)) begin
        plan_w[1] <= plan_queue.size() != 0 && !regs_all_init_active_q
            ? plan_queue.pop_front() : idle_plan();
        for (int round = 2; round <= PLAN_ROUNDS; round++) plan_w[round] <= plan_w[round-1];
      end
    end
  end

  // The decision of round W+4 is a flop valid at L4, the first phase of W+5.
  logic eval_otable_accept_l4;

  assign eval_otable_accept_l4 = plan_w[5].order.kind == EVENT_ORDER && plan_w[5].expected.accept;

  // KILL BITS
  logic kill_all_global_q;
  logic [SESSIONS-1:0] kill_all_session_q;
  logic [ACCOUNTS-1:0] kill_all_account_q;
  logic kill_otable_visit_generation_q;

  // DEVICE UNDER TEST
  order_flags_t otable_eval_flags_l3;
  reservation_t otable_expo_order_reservation_l2;
  reservation_t otable_expo_report_reject_l2;
  reservation_t otable_expo_report_accept_l2;
  logic otable_expo_same_entry_l2;
  release_t otable_expo_release_l2;
  logic otable_kill_visit_valid_l5;
  logic otable_kill_visit_mark_l5;
  order_entry_t otable_kill_visit_entry_l5;
  logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5;
  logic otable_kill_rewalk_l5;
  logic otable_audit_report_hit_l5;
  logic otable_audit_overfill_l5;
  logic otable_regs_read_valid_l5;
  logic [ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_l5;

  erd_order_table dut (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .ingress_all_order_w2            (plan_w[2].order),
      .ingress_all_order_w3            (plan_w[3].order),
      .ingress_all_order_w4            (plan_w[4].order),
      .ingress_all_report_w2           (plan_w[2].report),
      .ingress_all_report_w3           (plan_w[3].report),
      .ingress_all_report_w4           (plan_w[4].report),
      .regs_all_init_active_q          (regs_all_init_active_q),
      .regs_all_init_row_q             (regs_all_init_row_q),
      .mul_all_order_products_w4       (plan_w[4].order_products),
      .mul_all_report_products_w4      (plan_w[4].report_products),
      .eval_otable_accept_l4           (eval_otable_accept_l4),
      .kill_all_global_q               (kill_all_global_q),
      .kill_all_session_q              (kill_all_session_q),
      .kill_all_account_q              (kill_all_account_q),
      .kill_otable_visit_generation_q  (kill_otable_visit_generation_q),
      .regs_state_write_row_q          (plan_w[4].write_row),
      .otable_eval_flags_l3            (otable_eval_flags_l3),
      .otable_expo_order_reservation_l2(otable_expo_order_reservation_l2),
      .otable_expo_report_reject_l2    (otable_expo_report_reject_l2),
      .otable_expo_report_accept_l2    (otable_expo_report_accept_l2),
      .otable_expo_same_entry_l2       (otable_expo_same_entry_l2),
      .otable_expo_release_l2          (otable_expo_release_l2),
      .otable_kill_visit_valid_l5      (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5       (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5      (otable_kill_visit_entry_l5),
      .otable_kill_visit_left_l5       (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5           (otable_kill_rewalk_l5),
      .otable_audit_report_hit_l5      (otable_audit_report_hit_l5),
      .otable_audit_overfill_l5        (otable_audit_overfill_l5),
      .otable_regs_read_valid_l5       (otable_regs_read_valid_l5),
      .otable_regs_read_row_l5         (otable_regs_read_row_l5)
  );

  // CHECKS
  // The loop stages of window W are phases 0 to 3 of round W+4 (plan_w[4]), and its results leave
  // at phase 1 of round W+5 (plan_w[5]).
  int windows_checked;
  int model_marks;
  int model_rewalks;
  int model_overfills;
  int model_duplicates;
  int model_full;
  int model_unknown;
  int model_pending_rejects;
  int model_same_round;

  function automatic logic [NOTIONAL_WIDTH-1:0] notional_after(input reservation_t change,
                                                               input release_t product);
    logic [NOTIONAL_SUM_WIDTH-1:0] released;
    logic [NOTIONAL_SUM_WIDTH-1:0] floor;
    released = NOTIONAL_SUM_WIDTH'(change.notional_base);
    if (change.notional_release) released = released - (product.sum + product.carry);
    floor = NOTIONAL_SUM_WIDTH'(change.notional_floor);
    if (change.notional_floored && $signed(floor) > $signed(released)) released = floor;
    return released[NOTIONAL_WIDTH-1:0];
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic string describe(input plan_t plan);
    return $sformatf(
        "order kind %0d type %0d phase %0d key %0d/%h acct %0d q %0d | report kind %0d type %0d req %0d phase %0d key %0d/%h acct %0d q %0d set %0d way %0d",
        plan.order.kind,
        plan.order.event_type,
        plan.order.arrival_phase,
        plan.order.session,
        plan.order.client_order_id,
        plan.order.account,
        plan.order.quantity,
        plan.report.kind,
        plan.report.event_type,
        plan.report.request,
        plan.report.arrival_phase,
        plan.report.session,
        plan.report.client_order_id,
        plan.report.account,
        plan.report.quantity,
        plan.report.access.row,
        plan.report.access.way
    );
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  task automatic check_stages();
    int failed_before;
    expect_t expected;
    reservation_t report_change;
    if (!rst_n || regs_all_init_active_q) return;
    failed_before = failed;

    // L2: reservations and the release product
    if (phase_q == 2'd2) begin
      expected = plan_w[4].expected;
      report_change = expected.accept ? otable_expo_report_accept_l2 : otable_expo_report_reject_l2;
      if (expected.order_valid) begin
        check(otable_expo_order_reservation_l2.applies == expected.order_applies, "order applies");
        if (expected.order_applies) begin
          check(otable_expo_order_reservation_l2.sell == expected.order_sell, "order side");
        end
        if (expected.order_terms && !expected.flags.unknown_order) begin
          check(otable_expo_order_reservation_l2.quantity_after == expected.order_quantity_after,
                $sformatf(
                "order quantity after %0d, expected %0d",
                otable_expo_order_reservation_l2.quantity_after,
                expected.order_quantity_after
                ));
          check(notional_after(otable_expo_order_reservation_l2, otable_expo_release_l2
                ) == expected.order_notional_after, "order notional after");
          if (expected.order_before_known) begin
            check(
                otable_expo_order_reservation_l2.quantity_before == expected.order_quantity_before,
                "order quantity before");
            check(
                otable_expo_order_reservation_l2.notional_before == expected.order_notional_before,
                "order notional before");
          end
        end
        check(otable_expo_same_entry_l2 == expected.same_entry, "same entry");
      end
      if (expected.report_valid) begin
        check(report_change.applies == expected.report_hit, $sformatf(
              "report applies %0d, expected %0d", report_change.applies, expected.report_hit));
        if (expected.report_hit) begin
          check(report_change.sell == expected.report_sell, "report side");
          check(report_change.quantity_before == expected.report_quantity_before, $sformatf(
                "report quantity before %0d, expected %0d",
                report_change.quantity_before,
                expected.report_quantity_before
                ));
          check(report_change.quantity_after == expected.report_quantity_after, $sformatf(
                "report quantity after %0d, expected %0d",
                report_change.quantity_after,
                expected.report_quantity_after
                ));
          check(report_change.notional_before == expected.report_notional_before,
                "report notional before");
          check(notional_after(report_change, otable_expo_release_l2
                ) == expected.report_notional_after, "report notional after");

          // The exposure unit takes a floored sum without looking at the release bit, so a floor
          // must never come without a release, and only a fill may release.
          check(!report_change.notional_floored || report_change.notional_release,
                "report floored without a release");
          if (!expected.fill_release) begin
            check(!report_change.notional_release, "report released without a fill");
          end
        end
        if (expected.fill_release) begin
          check(
              otable_expo_release_l2.sum + otable_expo_release_l2.carry == expected.release_product,
              "fill release product");
        end
      end
    end

    // L3: order flags
    if (failed != failed_before && failed < 40) $display("  in %s", describe(plan_w[4]));
    if (phase_q == 2'd3 && plan_w[4].order.kind == EVENT_ORDER) begin
      expected = plan_w[4].expected;
      check(otable_eval_flags_l3 == expected.flags, $sformatf(
            "flags %b expected %b, type %0d",
            otable_eval_flags_l3,
            expected.flags,
            plan_w[4].order.event_type
            ));
      if (expected.flags.duplicate) model_duplicates++;
      if (expected.flags.set_full) model_full++;
      if (expected.flags.unknown_order) model_unknown++;
      if (expected.flags.cancel_pending || expected.flags.replace_pending) model_pending_rejects++;
      if (plan_w[4].report.kind != EVENT_NONE) model_same_round++;
    end

    // L5: results of the report lane
    if (phase_q == 2'd1) begin
      expected = plan_w[5].expected;
      check(otable_audit_report_hit_l5 == (expected.report_valid && expected.report_hit),
            "report hit");
      check(otable_audit_overfill_l5 == expected.overfill, "overfill");
      check(otable_kill_rewalk_l5 == expected.rewalk, "rewalk");
      check(otable_kill_visit_valid_l5 == expected.visit, "visit valid");
      check(otable_kill_visit_mark_l5 == expected.mark, "visit mark");
      check(otable_kill_visit_left_l5 == expected.left, $sformatf(
            "visit left %0d, expected %0d", otable_kill_visit_left_l5, expected.left));
      if (expected.mark) begin
        check(
            otable_kill_visit_entry_l5.session == expected.marked.session
              && otable_kill_visit_entry_l5.client_order_id == expected.marked.client_order_id
              && otable_kill_visit_entry_l5.account == expected.marked.account
              && otable_kill_visit_entry_l5.instrument == expected.marked.instrument
              && otable_kill_visit_entry_l5.side == expected.marked.side,
            "marked entry");
        model_marks++;
      end
      check(otable_regs_read_valid_l5 == expected.read, "register read valid");
      if (expected.read) begin
        check(otable_regs_read_row_l5 == expected.read_row, "register read row");
      end
      if (expected.rewalk) model_rewalks++;
      if (expected.overfill) model_overfills++;
      if (plan_w[5].order.kind != EVENT_NONE || plan_w[5].report.kind != EVENT_NONE) begin
        windows_checked++;
      end
      if (failed != failed_before && failed < 40) $display("  in %s", describe(plan_w[5]));
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      check_stages();
    end
  end

  // KEYS
  key_t pool[POOL_KEYS];
  bit pool_home[POOL_KEYS];

  function automatic key_t key_in_set(input logic [OPEN_SET_WIDTH-1:0] set,
                                      input logic [SESSION_FIELD_WIDTH-1:0] session,
                                      input bit home);
    key_t key;
    key.session = session;
    key.account = HOME_ACCOUNT[home];
    key.instrument = HOME_INSTRUMENT[home];
    do begin
      key.client_order_id = {$urandom(), $urandom()};
    end while (open_set_hash(
        session[SESSION_INDEX_WIDTH-1:0], key.client_order_id
    ) != set);
    return key;
  endfunction

  // Keeps the queue short, so that kill changes made between calls land near their window.
  task automatic send(input plan_t plan);
    add_products(plan);
    while (plan_queue.size() >= 2) @(posedge clk);
    model_window(plan);
    plan_queue.push_back(plan);
  endtask

  task automatic send_order(input lane_t order);
    plan_t plan = idle_plan();
    plan.order = order;
    send(plan);
  endtask

  task automatic send_report(input lane_t report);
    plan_t plan = idle_plan();
    plan.report = report;
    send(plan);
  endtask

  task automatic send_pair(input lane_t order, input lane_t report);
    plan_t plan = idle_plan();
    plan.order  = order;
    plan.report = report;
    send(plan);
  endtask

  task automatic drain();
    while (plan_queue.size() != 0) @(posedge clk);
    repeat (DRAIN_WINDOWS * PHASES) @(posedge clk);
  endtask

  // DIRECTED CASES
  task automatic directed_cases();
    key_t key_a;
    key_t key_b;
    key_t same_set[WAYS+1];
    key_t wrong;

    key_a = key_in_set(4'd5, 8'd1, 1'b0);
    key_b = key_in_set(4'd5, 8'd2, 1'b1);

    // New, then cancel in the next window, then a second cancel in the window after
    send_order(order_event(key_a, ORDER_NEW, SIDE_BUY, 40'sd100, 32'd50, 0));
    send_order(order_event(key_a, ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 2));
    send_order(order_event(key_a, ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 1));
    send_report(report_event(key_a, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));

    // Duplicate in the next window and in the window after
    send_order(order_event(key_b, ORDER_NEW, SIDE_SELL, -40'sd250, 32'd30, 3));
    send_order(order_event(key_b, ORDER_NEW, SIDE_SELL, -40'sd250, 32'd30, 0));
    send(idle_plan());
    send_order(order_event(key_b, ORDER_NEW, SIDE_SELL, -40'sd250, 32'd30, 1));

    // Report then order in one window, then order then report
    send_pair(order_event(key_b, ORDER_REPLACE, SIDE_SELL, -40'sd260, 32'd40, 1), report_event(
              key_b, REPORT_ACK, ORDER_NEW, 40'sd0, 32'd0, 0));
    send_pair(order_event(key_b, ORDER_REPLACE, SIDE_SELL, -40'sd270, 32'd45, 0), report_event(
              key_b, REPORT_PARTIAL_FILL, ORDER_NEW, -40'sd250, 32'd10, 2));
    send_pair(order_event(key_b, ORDER_CANCEL, SIDE_SELL, 40'sd0, 32'd0, 3), report_event(
              key_b, REPORT_ACK, ORDER_REPLACE, -40'sd260, 32'd25, 3));
    send_pair(order_event(key_b, ORDER_REPLACE, SIDE_SELL, -40'sd280, 32'd20, 2), report_event(
              key_b, REPORT_REJECT, ORDER_CANCEL, 40'sd0, 32'd0, 1));

    // Fill and replace of one order in one round, both orders
    key_a = key_in_set(4'd6, 8'd3, 1'b0);
    send_order(order_event(key_a, ORDER_NEW, SIDE_BUY, 40'sd77, 32'd100, 0));
    send_pair(order_event(key_a, ORDER_REPLACE, SIDE_BUY, 40'sd78, 32'd90, 2), report_event(
              key_a, REPORT_PARTIAL_FILL, ORDER_NEW, 40'sd77, 32'd15, 1));
    send_pair(order_event(key_a, ORDER_REPLACE, SIDE_BUY, 40'sd79, 32'd80, 0), report_event(
              key_a, REPORT_FULL_FILL, ORDER_NEW, 40'sd77, 32'd30, 3));
    send_report(report_event(key_a, REPORT_REJECT, ORDER_REPLACE, 40'sd77, 32'd55, 0));
    send_pair(order_event(key_a, ORDER_REPLACE, SIDE_BUY, 40'sd81, 32'd60, 1), report_event(
              key_a, REPORT_FULL_FILL, ORDER_NEW, 40'sd77, 32'd55, 1));
    send_report(report_event(key_a, REPORT_REJECT, ORDER_REPLACE, 40'sd81, 32'd0, 2));

    // Full set: four entries, then a fifth key, then a free way again
    for (int index = 0; index <= WAYS; index++) begin
      same_set[index] = key_in_set(4'd11, 8'(index + 4), index[0]);
    end
    for (int index = 0; index < WAYS; index++) begin
      send_order(order_event(same_set[index], ORDER_NEW, SIDE_BUY, 40'sd10, 32'(index + 1), 0));
    end
    send_order(order_event(same_set[WAYS], ORDER_NEW, SIDE_BUY, 40'sd10, 32'd9, 0));
    send_pair(order_event(same_set[WAYS], ORDER_NEW, SIDE_BUY, 40'sd10, 32'd9, 1), report_event(
              same_set[1], REPORT_UNSOLICITED, ORDER_NEW, 40'sd0, 32'd0, 0));
    send_order(order_event(same_set[1], ORDER_NEW, SIDE_BUY, 40'sd10, 32'd9, 0));

    // Cancel and replace mismatches
    wrong = same_set[2];
    wrong.account = wrong.account + 1'b1;
    send_order(order_event(wrong, ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 0));
    wrong = same_set[2];
    wrong.instrument = wrong.instrument + 1'b1;
    send_order(order_event(wrong, ORDER_REPLACE, SIDE_BUY, 40'sd12, 32'd3, 0));
    wrong = same_set[2];
    wrong.session = OUT_OF_RANGE_SESSION;
    send_order(order_event(wrong, ORDER_REPLACE, SIDE_BUY, 40'sd12, 32'd3, 0));
    wrong = key_in_set(4'd11, 8'd9, 1'b0);
    send_order(order_event(wrong, ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 0));
    send_report(report_event(wrong, REPORT_PARTIAL_FILL, ORDER_NEW, 40'sd1, 32'd1, 0));

    // Report types on one order
    key_a = key_in_set(4'd12, 8'd5, 1'b1);
    send_order(order_event(key_a, ORDER_NEW, SIDE_SELL, 40'sd300, 32'd20, 0));
    send_report(report_event(key_a, REPORT_ACK, ORDER_NEW, 40'sd0, 32'd0, 0));
    send_report(report_event(key_a, REPORT_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));
    send_report(report_event(key_a, REPORT_PARTIAL_FILL, ORDER_NEW, 40'sd300, 32'd5, 0));
    send_order(order_event(key_a, ORDER_REPLACE, SIDE_SELL, 40'sd310, 32'd30, 0));
    send_order(order_event(key_a, ORDER_REPLACE, SIDE_SELL, 40'sd320, 32'd30, 0));
    send_report(report_event(key_a, REPORT_PARTIAL_FILL, ORDER_NEW, 40'sd300, 32'd40, 0));
    send_report(report_event(key_a, REPORT_ACK, ORDER_REPLACE, 40'sd310, 32'd12, 0));
    send_order(order_event(key_a, ORDER_CANCEL, SIDE_SELL, 40'sd0, 32'd0, 0));
    send_order(order_event(key_a, ORDER_REPLACE, SIDE_SELL, 40'sd330, 32'd5, 0));
    send_report(report_event(key_a, REPORT_REJECT, ORDER_CANCEL, 40'sd0, 32'd0, 0));
    begin
      lane_t malformed = report_event(key_a, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0);
      malformed.bad_field = 1'b1;
      send_report(malformed);
      malformed.bad_field = 1'b0;
      malformed.framing_error = 1'b1;
      send_report(malformed);
    end
    send_report(report_event(key_a, REPORT_FULL_FILL, ORDER_NEW, 40'sd300, 32'd12, 0));
    key_b = key_in_set(4'd12, 8'd6, 1'b0);
    send_order(order_event(key_b, ORDER_NEW, SIDE_BUY, 40'sd5, 32'd5, 0));
    send_report(report_event(key_b, REPORT_REJECT, ORDER_NEW, 40'sd0, 32'd0, 0));
    send_order(order_event(key_b, ORDER_NEW, SIDE_BUY, 40'sd5, 32'd5, 0));
    send_report(report_event(key_b, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));

    // Every kind of close, each on an entry of its own
    for (int index = 0; index < 5; index++) begin
      same_set[index] = key_in_set(4'd8, 8'(index + 16), index[0]);
      send_order(order_event(same_set[index], ORDER_NEW, SIDE_SELL, 40'sd60, 32'd8, 0));
    end
    send_report(report_event(same_set[0], REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));
    send_report(report_event(same_set[1], REPORT_UNSOLICITED, ORDER_NEW, 40'sd0, 32'd0, 0));
    send_report(report_event(same_set[2], REPORT_REJECT, ORDER_NEW, 40'sd0, 32'd0, 0));
    send_report(report_event(same_set[3], REPORT_FULL_FILL, ORDER_NEW, 40'sd60, 32'd8, 0));
    send_order(order_event(same_set[4], ORDER_REPLACE, SIDE_SELL, 40'sd61, 32'd4, 0));
    send_report(report_event(same_set[4], REPORT_ACK, ORDER_REPLACE, 40'sd61, 32'd0, 0));

    // Back-to-back orders on one key with the middle one rejected
    key_a = key_in_set(4'd13, 8'd7, 1'b0);
    send_order(order_event(key_a, ORDER_NEW, SIDE_BUY, 40'sd50, 32'd10, 0));
    begin
      plan_t plan = idle_plan();
      plan.order = order_event(key_a, ORDER_REPLACE, SIDE_BUY, 40'sd55, 32'd11, 0);
      plan.static_ok = 1'b0;
      send(plan);
    end
    send_order(order_event(key_a, ORDER_REPLACE, SIDE_BUY, 40'sd56, 32'd12, 0));
    drain();

    // Walker: three killed entries and one live entry in one set, visits in back-to-back windows
    kill_all_account_q[ACCOUNT_INDEX_WIDTH'(KILLED_ACCOUNT)] = 1'b1;
    for (int index = 0; index < WAYS; index++) begin
      same_set[index] = key_in_set(4'd15, 8'(index + 8), index != 2);
      send_order(order_event(same_set[index], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0));
    end
    send_pair(order_event(same_set[0], ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 0), visit_event(4'd15
              ));
    send_pair(order_event(same_set[3], ORDER_REPLACE, SIDE_BUY, 40'sd21, 32'd5, 3), visit_event(
              4'd15));
    send_report(visit_event(4'd15));
    send_report(visit_event(4'd15));
    send_report(visit_event(4'd15));
    send_report(report_event(same_set[1], REPORT_REJECT, ORDER_CANCEL, 40'sd0, 32'd0, 0));
    send_report(visit_event(4'd15));
    send_report(visit_event(4'd15));
    send_report(report_event(same_set[0], REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));
    send_report(visit_event(4'd15));

    // Walker: an order earlier in the round fills a lower way of a killed scope
    for (int index = 0; index < 3; index++) begin
      same_set[index] = key_in_set(4'd10, 8'(index + 12), index != 0);
    end
    send_order(order_event(same_set[0], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0));
    send_order(order_event(same_set[1], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0));
    send_report(report_event(same_set[0], REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));
    send(idle_plan());
    same_set[3] = key_in_set(4'd7, 8'd12, 1'b0);
    send_order(order_event(same_set[3], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0));
    send(idle_plan());
    send_pair(order_event(same_set[2], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0), visit_event(4'd10));
    send_order(order_event(same_set[3], ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 0));
    send_report(visit_event(4'd10));
    send_report(visit_event(4'd10));
    drain();

    // Walker: a visit right after one that marked in its set, with a client cancel ahead of it on
    // its first choice. The row of its second choice is not held, so it marks nothing and counts
    // the entry as left, and the next visit marks it.
    for (int index = 0; index < 3; index++) begin
      same_set[index] = key_in_set(4'd4, 8'(index + 20), 1'b1);
      send_order(order_event(same_set[index], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0));
    end
    send(idle_plan());
    send_report(visit_event(4'd4));
    begin
      plan_t plan = idle_plan();
      plan.order = order_event(same_set[1], ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 0);
      plan.report = visit_event(4'd4);
      plan.visit_unheld = 1'b1;
      send(plan);
    end
    send(idle_plan());
    send_report(visit_event(4'd4));

    // Walker: a visit of an older generation is dropped and leaves its set alone
    same_set[3] = key_in_set(4'd4, 8'd24, 1'b1);
    send_order(order_event(same_set[3], ORDER_NEW, SIDE_BUY, 40'sd20, 32'd4, 0));
    begin
      lane_t dropped = visit_event(4'd4);
      dropped.visit_generation = 1'b1;
      send(idle_plan());
      send_report(dropped);
      send_report(visit_event(4'd4));
    end
    drain();
    kill_all_account_q[ACCOUNT_INDEX_WIDTH'(KILLED_ACCOUNT)] = 1'b0;

    // Register accesses: write a row, read it back in the next window, other tables ignored
    begin
      plan_t plan = idle_plan();
      order_entry_t row = '0;
      row.valid = 1'b1;
      row.session = 5'd9;
      row.client_order_id = 64'h1234;
      row.account = HOME_ACCOUNT[0];
      row.instrument = HOME_INSTRUMENT[0];
      row.live.leaves = 32'd7;
      plan.report = access_event(4'd2, 3, 1'b1, TABLE_OPEN_ORDER);
      plan.write_row = 640'(row);
      send(plan);
      send_report(access_event(4'd2, 3, 1'b0, TABLE_OPEN_ORDER));
      plan = idle_plan();
      plan.report = access_event(4'd2, 3, 1'b1, TABLE_POSITION);
      plan.write_row = '1;
      send(plan);
      send_report(access_event(4'd2, 3, 1'b0, TABLE_OPEN_ORDER));
    end
    drain();
  endtask

  // VISITS BEHIND A ROUND ON THEIR SET
  // A set of killed entries meets one window of traffic and then two visits. The first visit
  // chooses its ways while that window's round is still in flight, and it must still mark the lowest
  // markable entry. Every order kind meets a close, a fill or a row write ahead of it, a close behind
  // it or nothing, in a full set and in a set with one free way, under both decisions.
  typedef enum int {
    CASE_NEW,
    CASE_DUPLICATE,
    CASE_CANCEL,
    CASE_REPLACE
  } case_order_e;

  typedef enum int {
    CASE_QUIET,
    CASE_CLOSE_FIRST,
    CASE_FILL_FIRST,
    CASE_WRITE_FIRST,
    CASE_CLOSE_AFTER
  } case_report_e;

  localparam int CASE_ORDERS = 4;
  localparam int CASE_REPORTS = 5;
  localparam logic [OPEN_SET_WIDTH-1:0] CASE_SET = 4'd0;

  task automatic round_ahead_case(input case_order_e order_case, input case_report_e report_case,
                                  input int entries, input bit static_ok);
    key_t entry_keys[WAYS];
    key_t fresh;
    key_t named;
    logic [WAY_WIDTH-1:0] target;
    plan_t plan = idle_plan();

    for (int index = 0; index < entries; index++) begin
      entry_keys[index] = key_in_set(CASE_SET, 8'(index + 1), 1'b1);
      send_order(order_event(entry_keys[index], ORDER_NEW, SIDE_BUY, 40'sd30, 32'd4, 0));
    end
    fresh  = key_in_set(CASE_SET, 8'd5, 1'b0);

    // A cancel or replace names way 0, the first that a visit takes. A new order meets the report
    // lane on way 2, so that way 0 is neither its key nor the way freed for it.
    target = order_case == CASE_CANCEL || order_case == CASE_REPLACE ? 0 : 2;
    named  = entry_keys[target];
    case (order_case)
      CASE_NEW: plan.order = order_event(fresh, ORDER_NEW, SIDE_BUY, 40'sd31, 32'd6, 1);
      CASE_DUPLICATE: plan.order = order_event(named, ORDER_NEW, SIDE_BUY, 40'sd31, 32'd6, 1);
      CASE_CANCEL: plan.order = order_event(named, ORDER_CANCEL, SIDE_BUY, 40'sd0, 32'd0, 1);
      default: plan.order = order_event(named, ORDER_REPLACE, SIDE_BUY, 40'sd32, 32'd7, 1);
    endcase
    plan.static_ok = static_ok;

    case (report_case)
      CASE_CLOSE_FIRST: begin
        plan.report = report_event(named, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0);
      end
      CASE_FILL_FIRST: begin
        plan.report = report_event(named, REPORT_PARTIAL_FILL, ORDER_NEW, 40'sd30, 32'd1, 0);
      end
      CASE_WRITE_FIRST: begin
        plan.report = access_event(CASE_SET, WAY_WIDTH'(target), 1'b1, TABLE_OPEN_ORDER);
        plan.order.arrival_phase = PHASE_WIDTH'(PHASES - 1);
      end
      CASE_CLOSE_AFTER: begin
        plan.report = report_event(named, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 2);
        plan.order.arrival_phase = 0;
      end
      default: ;
    endcase
    send(plan);
    send_report(visit_event(CASE_SET));
    send_report(visit_event(CASE_SET));

    // Empty the set for the next case
    for (int index = 0; index < entries; index++) begin
      send_report(report_event(entry_keys[index], REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0
                  ));
    end
    send_report(report_event(fresh, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));
  endtask

  task automatic round_ahead_cases();
    int marks_before;
    int cases;
    marks_before = model_marks;
    cases = 0;
    kill_all_account_q[ACCOUNT_INDEX_WIDTH'(KILLED_ACCOUNT)] = 1'b1;
    for (int order_case = 0; order_case < CASE_ORDERS; order_case++) begin
      for (int report_case = 0; report_case < CASE_REPORTS; report_case++) begin
        for (int entries = WAYS - 1; entries <= WAYS; entries++) begin
          for (int static_ok = 0; static_ok < 2; static_ok++) begin
            round_ahead_case(case_order_e'(order_case), case_report_e'(report_case), entries,
                             1'(static_ok));
            cases++;
          end
        end
      end
    end
    drain();
    kill_all_account_q[ACCOUNT_INDEX_WIDTH'(KILLED_ACCOUNT)] = 1'b0;

    // Every case leaves at least two markable entries for its two visits.
    check(model_marks - marks_before >= 2 * cases, "visits behind a round on their set");
  endtask

  // SAME-ROUND CASES
  // Every report type and request against a new order, a replace and a cancel of one open order,
  // with the report first, the order first and both in one cycle. Each case starts from its own
  // fresh entry, acknowledged, with a pending replace for half of them, and closes it at the end.
  // The sets used are odd, apart from the random traffic's.
  task automatic same_round_cases();
    localparam logic [PHASE_WIDTH-1:0] ORDER_PHASE[3] = '{2'd1, 2'd0, 2'd2};
    localparam logic [PHASE_WIDTH-1:0] REPORT_PHASE[3] = '{2'd0, 2'd1, 2'd2};
    int session = 16;
    for (int report_type = 0; report_type < REPORT_TYPES; report_type++) begin
      for (int request = 0; request < 3; request++) begin
        for (int order_type = 0; order_type < 3; order_type++) begin
          for (int order = 0; order < 3; order++) begin
            key_t key;
            bit   pending;
            session = session == 31 ? 16 : session + 1;
            key = key_in_set(OPEN_SET_WIDTH'(report_type * 2 + 1), 8'(session), 1'(order_type));
            pending = (report_type + order) % 2 == 1;
            if (order_type != ORDER_NEW) begin
              send_order(order_event(key, ORDER_NEW, SIDE_SELL, 40'sd120, 32'd40, 0));
              send_report(report_event(key, REPORT_ACK, ORDER_NEW, 40'sd0, 32'd0, 0));
              if (pending) begin
                send_order(order_event(key, ORDER_REPLACE, SIDE_SELL, 40'sd110, 32'd25, 1));
              end
            end
            send_pair(order_event(
                      key,
                      order_type_e'(order_type),
                      SIDE_SELL,
                      40'sd130,
                      32'(order_type == ORDER_REPLACE ? 60 : 45),
                      ORDER_PHASE[order]
                      ), report_event(
                      key,
                      report_type_e'(report_type),
                      order_type_e'(request),
                      40'sd125,
                      32'(10 + 15 * order),
                      REPORT_PHASE[order]
                      ));
            send_report(report_event(key, REPORT_PARTIAL_FILL, ORDER_NEW, 40'sd121, 32'd5, 3));
            send_report(report_event(key, REPORT_CANCEL_ACK, ORDER_CANCEL, 40'sd0, 32'd0, 0));
          end
        end
      end
    end
    drain();
  endtask

  // RANDOM TRAFFIC
  function automatic key_t pool_key(output logic [POOL_INDEX_WIDTH-1:0] index);
    index = POOL_INDEX_WIDTH'($urandom_range(POOL_KEYS - 1));
    return pool[index];
  endfunction

  function automatic logic signed [PRICE_WIDTH-1:0] random_price();
    return PRICE_WIDTH'(int'($urandom_range(2000)) - 1000);
  endfunction

  function automatic logic [PHASE_WIDTH-1:0] random_phase();
    return PHASE_WIDTH'($urandom_range(PHASES - 1));
  endfunction

  function automatic logic [WAY_WIDTH-1:0] random_way();
    return WAY_WIDTH'($urandom_range(WAYS - 1));
  endfunction

  function automatic logic [OPEN_SET_WIDTH-1:0] random_pool_set();
    return POOL_SET[$urandom_range(POOL_SETS-1)];
  endfunction

  task automatic random_traffic();
    for (int index = 0; index < POOL_KEYS; index++) begin
      pool_home[index] = index[0];
      pool[index] =
          key_in_set(POOL_SET[index/POOL_KEYS_PER_SET], 8'(1 + index % 3), pool_home[index]);
    end

    for (int window = 0; window < RANDOM_WINDOWS; window++) begin
      plan_t plan = idle_plan();
      logic [POOL_INDEX_WIDTH-1:0] index;
      key_t key;

      // Kill bits change only on an idle pipeline, because the reduction samples them a cycle
      // ahead of the model.
      if (window == RANDOM_WINDOWS / 3 || window == 2 * RANDOM_WINDOWS / 3) begin
        drain();
        kill_all_account_q[ACCOUNT_INDEX_WIDTH'(KILLED_ACCOUNT)] = window == RANDOM_WINDOWS / 3;
      end

      if (chance(75)) begin
        key = pool_key(index);
        if (chance(8)) key.account = HOME_ACCOUNT[!pool_home[index]];
        if (chance(4)) key.instrument = HOME_INSTRUMENT[!pool_home[index]];
        plan.order = order_event(
            key,
            order_type_e'($urandom_range(
                2
            )),
            side_e'($urandom_range(
                1
            )),
            random_price(),
            QUANTITY_WIDTH'($urandom_range(
                1, 120
            )),
            random_phase()
        );
        plan.static_ok = !chance(STATIC_REJECT_PERCENT);
      end

      if (chance(70)) begin
        key = pool_key(index);
        if (chance(5)) key.account = HOME_ACCOUNT[!pool_home[index]];
        plan.report = report_event(
            key,
            report_type_e'($urandom_range(
                REPORT_TYPES - 1
            )),
            order_type_e'($urandom_range(
                2
            )),
            random_price(),
            QUANTITY_WIDTH'($urandom_range(
                0, 70
            )),
            random_phase()
        );
        if (chance(3)) plan.report.bad_field = 1'b1;
      end else if (chance(50)) begin
        plan.report = visit_event(random_pool_set());
      end else if (chance(30)) begin
        plan.report = access_event(random_pool_set(), random_way(), 1'b0, TABLE_OPEN_ORDER);
      end else if (chance(5)) begin
        // A written row takes the way that already holds its key, or a free way, so that the
        // table keeps one way per key.
        order_entry_t row = '0;
        int set;
        int way = -1;
        key = pool_key(index);
        row.valid = 1'b1;
        row.session = key.session[SESSION_INDEX_WIDTH-1:0];
        row.client_order_id = key.client_order_id;
        row.account = key.account;
        row.instrument = key.instrument;
        row.live.leaves = 32'd3;
        set = int'(open_set_hash(row.session, row.client_order_id));
        for (int candidate = WAYS - 1; candidate >= 0; candidate--) begin
          if (!model_row(set, candidate).valid) way = candidate;
        end
        for (int candidate = WAYS - 1; candidate >= 0; candidate--) begin
          if (same_key(model_row(set, candidate), order_event(key, ORDER_NEW, SIDE_BUY, '0, '0, 0)))
            way = candidate;
        end
        if (way >= 0) begin
          plan.report = access_event(OPEN_SET_WIDTH'(set), WAY_WIDTH'(way), 1'b1, TABLE_OPEN_ORDER);
          plan.write_row = 640'(row);
        end
      end
      send(plan);
    end
    drain();
  endtask

  // TABLE SWEEP
  // Reads every row back through register accesses at the end.
  task automatic sweep_table();
    for (int set = 0; set < OPEN_SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        send_report(access_event(OPEN_SET_WIDTH'(set), WAY_WIDTH'(way), 1'b0, TABLE_OPEN_ORDER));
      end
    end
    drain();
  endtask

  // MAIN
  initial begin
    passed = 0;
    failed = 0;
    windows_checked = 0;
    model_same_round = 0;
    model_marks = 0;
    model_rewalks = 0;
    model_overfills = 0;
    model_duplicates = 0;
    model_full = 0;
    model_unknown = 0;
    model_pending_rejects = 0;
    kill_all_global_q = 1'b0;
    kill_all_session_q = '0;
    kill_all_account_q = '0;
    kill_otable_visit_generation_q = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    wait (!regs_all_init_active_q);
    @(posedge clk);

    directed_cases();
    round_ahead_cases();
    same_round_cases();
    check(model_duplicates >= 2 && model_full >= 2 && model_unknown >= 4, "directed loop rejects");
    check(model_marks >= 3 && model_rewalks >= 1 && model_overfills >= 1,
          "directed walker reports");
    random_traffic();
    sweep_table();

    $display("order_table: %0d windows, %0d marks, %0d duplicates, %0d set full, %0d unknown",
             windows_checked, model_marks, model_duplicates, model_full, model_unknown);
    $display("order_table: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "order_table: failures");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("order_table: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "order_table: time-out");
  end

endmodule
