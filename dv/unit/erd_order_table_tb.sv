module erd_order_table_tb;
  import erd_pkg::*;

  localparam int CLOCK_HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 4;
  localparam int TIMEOUT_CYCLES = 200_000;
  localparam int DRAIN_WINDOWS = 8;
  localparam int RANDOM_WINDOWS = 3000;
  localparam int PERCENT = 100;
  localparam int STATIC_REJECT_PERCENT = 15;
  localparam int PLAN_ROUNDS = 5;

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

  // WINDOW PLAN
  typedef struct {
    lane_t order;
    lane_t report;
    bit static_ok;
    order_products_t order_products;
    report_products_t report_products;
    logic [TABLE_DATA_WORDS*32-1:0] write_row;
  } plan_t;

  function automatic plan_t idle_plan();
    plan_t plan;
    plan.order = LANE_IDLE;
    plan.report = LANE_IDLE;
    plan.static_ok = 1'b1;
    plan.order_products = '0;
    plan.report_products = '0;
    plan.write_row = '0;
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

  // SCHEDULE DRIVER
  // Plays the lane registers of the ingress unit and the apply protocol of the check evaluator.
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

  function automatic bit report_first(input plan_t plan);
    return plan.report.kind != EVENT_NONE
        && (plan.order.kind == EVENT_NONE || plan.report.arrival_phase <= plan.order.arrival_phase);
  endfunction

  logic eval_all_apply_valid_a0;
  logic eval_all_apply_report_a0;
  lane_t eval_all_apply_event_a0;
  logic eval_all_apply_valid_a1;
  logic eval_all_apply_report_a1;
  logic eval_all_apply_accept_a1;
  order_flags_t otable_eval_flags_a1;
  logic slot_b;
  logic slot_report;
  logic slot_valid;
  lane_t slot_event;

  always_comb begin
    slot_b = phase_q[1];
    slot_report = report_first(plan_w[4]) ^ slot_b;
    slot_event = slot_report ? plan_w[4].report : plan_w[4].order;
    slot_valid = slot_event.kind != EVENT_NONE;
    eval_all_apply_valid_a0 = slot_valid && !phase_q[0];
    eval_all_apply_report_a0 = slot_report;
    eval_all_apply_event_a0 = slot_event;
    eval_all_apply_valid_a1 = slot_valid && phase_q[0];
    eval_all_apply_report_a1 = slot_report;
    eval_all_apply_accept_a1 = slot_report || (plan_w[4].static_ok && otable_eval_flags_a1 == '0);
  end

  // KILL BITS AND REGISTER ROW
  logic kill_all_global_q;
  logic [SESSIONS-1:0] kill_all_session_q;
  logic [ACCOUNTS-1:0] kill_all_account_q;

  // DEVICE UNDER TEST
  report_effect_t report_otable_effect_a0;
  logic otable_report_hit_a0;
  order_entry_t otable_report_entry_a0;
  logic otable_expo_hit_a0;
  order_entry_t otable_expo_old_entry_a0;
  order_entry_t otable_expo_new_entry_a0;
  logic otable_kill_visit_done_a1;
  logic otable_kill_visit_mark_a1;
  order_entry_t otable_kill_visit_entry_a1;
  logic otable_kill_rewalk_a1;
  logic otable_audit_report_hit_a1;
  logic otable_audit_overfill_a1;
  logic otable_regs_read_valid_a1;
  logic [ORDER_ENTRY_WIDTH-1:0] otable_regs_read_row_a1;

  erd_order_table dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingress_all_phase_q       (phase_q),
      .ingress_all_order_w2      (plan_w[2].order),
      .ingress_all_order_w3      (plan_w[3].order),
      .ingress_all_order_w4      (plan_w[4].order),
      .ingress_all_report_w2     (plan_w[2].report),
      .ingress_all_report_w3     (plan_w[3].report),
      .ingress_all_report_w4     (plan_w[4].report),
      .regs_all_init_active_q    (regs_all_init_active_q),
      .regs_all_init_row_q       (regs_all_init_row_q),
      .mul_all_order_products_w4 (plan_w[4].order_products),
      .eval_all_apply_valid_a0   (eval_all_apply_valid_a0),
      .eval_all_apply_report_a0  (eval_all_apply_report_a0),
      .eval_all_apply_event_a0   (eval_all_apply_event_a0),
      .eval_all_apply_valid_a1   (eval_all_apply_valid_a1),
      .eval_all_apply_report_a1  (eval_all_apply_report_a1),
      .eval_all_apply_accept_a1  (eval_all_apply_accept_a1),
      .kill_all_global_q         (kill_all_global_q),
      .kill_all_session_q        (kill_all_session_q),
      .kill_all_account_q        (kill_all_account_q),
      .regs_state_write_row_q    (plan_w[4].write_row),
      .report_otable_effect_a0   (report_otable_effect_a0),
      .otable_report_hit_a0      (otable_report_hit_a0),
      .otable_report_entry_a0    (otable_report_entry_a0),
      .otable_expo_hit_a0        (otable_expo_hit_a0),
      .otable_expo_old_entry_a0  (otable_expo_old_entry_a0),
      .otable_expo_new_entry_a0  (otable_expo_new_entry_a0),
      .otable_eval_flags_a1      (otable_eval_flags_a1),
      .otable_kill_visit_done_a1 (otable_kill_visit_done_a1),
      .otable_kill_visit_mark_a1 (otable_kill_visit_mark_a1),
      .otable_kill_visit_entry_a1(otable_kill_visit_entry_a1),
      .otable_kill_rewalk_a1     (otable_kill_rewalk_a1),
      .otable_audit_report_hit_a1(otable_audit_report_hit_a1),
      .otable_audit_overfill_a1  (otable_audit_overfill_a1),
      .otable_regs_read_valid_a1 (otable_regs_read_valid_a1),
      .otable_regs_read_row_a1   (otable_regs_read_row_a1)
  );

  erd_report_proc u_report_proc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ingress_all_phase_q       (phase_q),
      .ingress_all_report_w3     (plan_w[3].report),
      .ingress_all_report_w4     (plan_w[4].report),
      .mul_all_report_products_w4(plan_w[4].report_products),
      .eval_all_apply_valid_a0   (eval_all_apply_valid_a0),
      .eval_all_apply_report_a0  (eval_all_apply_report_a0),
      .eval_all_apply_event_a0   (eval_all_apply_event_a0),
      .otable_report_hit_a0      (otable_report_hit_a0),
      .otable_report_entry_a0    (otable_report_entry_a0),
      .report_otable_effect_a0   (report_otable_effect_a0)
  );

  // REFERENCE MODEL
  // Entries by (set, way), applied one event at a time in apply order.
  order_entry_t model_table[int];

  typedef struct {
    order_flags_t flags;
    bit change;
    int set;
    int way;
    order_entry_t image;
    bit expo_hit;
    order_entry_t expo_old;
    order_entry_t expo_new;
    bit report_hit;
    bit overfill;
    bit rewalk;
    bit mark;
    bit done;
    bit regs_read;
    order_entry_t read_row;
  } predict_t;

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

  function automatic bit killed(input order_entry_t entry);
    return kill_all_global_q || kill_all_session_q[entry.session]
        || (int'(entry.account) < ACCOUNTS && kill_all_account_q[int'(entry.account)]);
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

  function automatic predict_t predict(input lane_t event_lane, input plan_t plan);
    predict_t result;
    int key_way = -1;
    int free_way = -1;
    bit full_match;
    order_entry_t entry;

    result = '{default: '0};
    result.flags = '0;
    result.image = '0;
    result.expo_old = '0;
    result.expo_new = '0;
    result.read_row = '0;
    result.set = event_set(event_lane);
    result.way = 0;

    for (int way = WAYS - 1; way >= 0; way--) begin
      if (same_key(model_row(result.set, way), event_lane)) key_way = way;
      if (!model_row(result.set, way).valid) free_way = way;
    end
    entry = key_way >= 0 ? model_row(result.set, key_way) : '0;
    full_match = key_way >= 0 && entry.account == event_lane.account
        && entry.instrument == event_lane.instrument;

    case (event_lane.kind)
      EVENT_ORDER: begin
        case (event_lane.event_type)
          ORDER_NEW: begin
            result.flags.duplicate = key_way >= 0;
            result.flags.set_full = free_way < 0;
            result.change = key_way < 0 && free_way >= 0;
            result.way = free_way < 0 ? 0 : free_way;
            result.image = '0;
            result.image.valid = 1'b1;
            result.image.session = event_lane.session[SESSION_INDEX_WIDTH-1:0];
            result.image.client_order_id = event_lane.client_order_id;
            result.image.account = event_lane.account;
            result.image.instrument = event_lane.instrument;
            result.image.side = event_lane.side == SIDE_SELL;
            result.image.live.price = event_lane.price;
            result.image.live.leaves = event_lane.quantity;
            result.image.live.unit_notional = plan.order_products.unit_notional;
            result.image.live.open_notional = plan.order_products.notional;
            result.expo_new = result.change ? result.image : '0;
          end
          ORDER_CANCEL, ORDER_REPLACE: begin
            bit is_replace = event_lane.event_type == ORDER_REPLACE;
            result.flags.unknown_order = !full_match;
            result.flags.cancel_pending = full_match && entry.cancel_pending;
            result.flags.replace_pending = is_replace && full_match && entry.replace_pending;
            result.way = key_way;
            result.image = entry;
            if (is_replace) begin
              result.image.replace_pending = 1'b1;
              result.image.requested.leaves = event_lane.quantity;
              result.image.requested.open_notional = plan.order_products.notional;
            end else begin
              result.image.cancel_pending = 1'b1;
            end
            result.change = full_match && !entry.cancel_pending
                && !(is_replace && entry.replace_pending);
            result.expo_hit = full_match;
            result.expo_old = full_match ? entry : '0;
            result.expo_new = result.change ? result.image : result.expo_old;
          end
          default: ;
        endcase
      end

      EVENT_REPORT: begin
        bit malformed = event_lane.framing_error || event_lane.bad_field;
        result.report_hit = full_match && !malformed;
        result.way = key_way;
        result.image = entry;
        if (result.report_hit) begin
          logic [QUANTITY_WIDTH-1:0] fill = event_lane.quantity;
          bit close = 1'b0;
          live_terms_t carried;
          carried.price = event_lane.price;
          carried.leaves = event_lane.quantity;
          carried.unit_notional = plan.report_products.live_unit_notional;
          carried.open_notional = plan.report_products.live_notional;
          case (event_lane.event_type)
            REPORT_ACK: begin
              if (event_lane.request == ORDER_NEW) begin
                result.image.acknowledged = 1'b1;
                result.change = 1'b1;
              end else if (event_lane.request == ORDER_REPLACE) begin
                result.image.live = carried;
                result.image.replace_pending = 1'b0;
                result.image.requested = '0;
                close = carried.leaves == 0;
                result.change = 1'b1;
              end
            end
            REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
              result.overfill = fill > entry.live.leaves;
              if (fill >= entry.live.leaves) begin
                result.image.live.leaves = '0;
                result.image.live.open_notional = '0;
                close = !entry.replace_pending;
              end else begin
                result.image.live.leaves = entry.live.leaves - fill;
                result.image.live.open_notional = entry.live.open_notional
                    - NOTIONAL_WIDTH'(fill) * NOTIONAL_WIDTH'(entry.live.unit_notional);
              end
              result.change = 1'b1;
            end
            REPORT_CANCEL_ACK, REPORT_UNSOLICITED: begin
              close = 1'b1;
              result.change = 1'b1;
            end
            REPORT_REJECT: begin
              if (event_lane.request == ORDER_NEW) begin
                close = 1'b1;
              end else if (event_lane.request == ORDER_REPLACE) begin
                result.image.live = carried;
                result.image.replace_pending = 1'b0;
                result.image.requested = '0;
                close = carried.leaves == 0;
              end else begin
                result.image.cancel_pending = 1'b0;
                result.image.cancel_requested = 1'b0;
                result.rewalk = 1'b1;
              end
              result.change = 1'b1;
            end
            default: ;
          endcase
          if (close) result.image = '0;
          result.expo_hit = 1'b1;
          result.expo_old = entry;
          result.expo_new = result.change ? result.image : entry;
        end
      end

      EVENT_VISIT: begin
        int mark_way = -1;
        for (int way = WAYS - 1; way >= 0; way--) begin
          order_entry_t candidate = model_row(result.set, way);
          if (candidate.valid && !candidate.cancel_requested && !candidate.cancel_pending && killed(
                  candidate
              ))
            mark_way = way;
        end
        result.mark   = mark_way >= 0;
        result.done   = mark_way < 0;
        result.change = result.mark;
        if (result.mark) begin
          result.way = mark_way;
          result.image = model_row(result.set, mark_way);
          result.image.cancel_requested = 1'b1;
          result.image.cancel_pending = 1'b1;
        end
      end

      EVENT_ACCESS: begin
        if (event_lane.access.table_id == TABLE_OPEN_ORDER) begin
          result.way = int'(event_lane.access.way);
          if (event_lane.access.write) begin
            result.change = 1'b1;
            result.image  = plan.write_row[ORDER_ENTRY_WIDTH-1:0];
          end else begin
            result.regs_read = 1'b1;
            result.read_row  = model_row(result.set, result.way);
          end
        end
      end

      default: ;
    endcase
    return result;
  endfunction

  // CHECKS PER SUB-SLOT
  predict_t pending;
  int applied_events;
  int model_marks;
  int model_rewalks;
  int model_overfills;
  int model_duplicates;
  int model_full;
  int model_unknown;
  int model_pending_rejects;

  task automatic check_sub_slot();
    if (rst_n && eval_all_apply_valid_a0) begin
      pending = predict(eval_all_apply_event_a0, plan_w[4]);
      if (eval_all_apply_event_a0.kind inside {EVENT_ORDER, EVENT_REPORT}) begin
        check(otable_expo_hit_a0 == pending.expo_hit, $sformatf("expo hit, set %0d", pending.set));
        check(otable_expo_old_entry_a0 == pending.expo_old, "expo old entry");
        check(otable_expo_new_entry_a0 == pending.expo_new, "expo new entry");
      end else begin
        check(!otable_expo_hit_a0, "no expo hit for visits and accesses");
      end
    end

    if (rst_n && eval_all_apply_valid_a1) begin
      // verilator lint_off UNUSEDSIGNAL
      lane_t event_lane;  // kind and type are read
      // verilator lint_on UNUSEDSIGNAL
      bit applies;
      event_lane = eval_all_apply_report_a1 ? plan_w[4].report : plan_w[4].order;
      applies = pending.change && eval_all_apply_accept_a1;

      if (event_lane.kind == EVENT_ORDER) begin
        check(otable_eval_flags_a1 == pending.flags, $sformatf(
              "flags %b expected %b, type %0d set %0d",
              otable_eval_flags_a1,
              pending.flags,
              event_lane.event_type,
              pending.set
              ));
        if (pending.flags.duplicate) model_duplicates++;
        if (pending.flags.set_full) model_full++;
        if (pending.flags.unknown_order) model_unknown++;
        if (pending.flags.cancel_pending || pending.flags.replace_pending) model_pending_rejects++;
      end else begin
        check(otable_eval_flags_a1 == '0, "no flags for report-lane events");
      end
      check(otable_audit_report_hit_a1 == pending.report_hit, "report hit");
      check(otable_audit_overfill_a1 == pending.overfill, "overfill");
      check(otable_kill_rewalk_a1 == pending.rewalk, "rewalk");
      check(otable_kill_visit_mark_a1 == pending.mark, "visit mark");
      check(otable_kill_visit_done_a1 == pending.done, "visit done");
      check(otable_regs_read_valid_a1 == pending.regs_read, "register read valid");
      if (pending.mark) check(otable_kill_visit_entry_a1 == pending.image, "visit entry");
      if (pending.regs_read) begin
        check(otable_regs_read_row_a1 == pending.read_row, $sformatf(
              "register read set %0d way %0d", pending.set, pending.way));
      end
      check(dut.history_push == applies, "one history push per applied change");
      if (applies) begin
        check(dut.image_a1.row == pending.image, $sformatf(
              "post-image set %0d way %0d", pending.set, pending.way));
        check(int'(dut.image_a1.way) == pending.way && int'(dut.image_a1.set) == pending.set,
              "post-image set and way");
        model_table[slot_key(pending.set, pending.way)] = pending.image;
        applied_events++;
      end
      if (pending.mark) model_marks++;
      if (pending.rewalk) model_rewalks++;
      if (pending.overfill) model_overfills++;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      check_sub_slot();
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

    // Fill and replace of one order in adjacent sub-slots, both orders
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

    // Walker: an order in sub-slot A fills a lower way of a killed scope just before the visit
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
        order_entry_t row = '0;
        key = pool_key(index);
        row.valid = 1'b1;
        row.session = key.session[SESSION_INDEX_WIDTH-1:0];
        row.client_order_id = key.client_order_id;
        row.account = key.account;
        row.instrument = key.instrument;
        row.live.leaves = 32'd3;
        plan.report = access_event(open_set_hash(row.session, row.client_order_id), random_way(),
                                   1'b1, TABLE_OPEN_ORDER);
        plan.write_row = 640'(row);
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
    applied_events = 0;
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
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    wait (!regs_all_init_active_q);
    @(posedge clk);

    directed_cases();
    check(model_duplicates >= 2 && model_full >= 2 && model_unknown >= 4, "directed loop rejects");
    check(model_marks >= 3 && model_rewalks >= 1 && model_overfills >= 1,
          "directed walker reports");
    random_traffic();
    sweep_table();

    $display("order_table: %0d applied, %0d marks, %0d duplicates, %0d set full, %0d unknown",
             applied_events, model_marks, model_duplicates, model_full, model_unknown);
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
