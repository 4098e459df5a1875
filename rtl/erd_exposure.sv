// Position and credit exposure of the round loop, with the account token bucket.
module erd_exposure
  import erd_pkg::*;
#(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2,
    localparam int KEY_WIDTH = ACCOUNT_FIELD_WIDTH + INSTRUMENT_FIELD_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // LANES
    // Lane records are read only for keys, types, terms and access fields.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w3,
    input lane_t ingress_all_order_w4,
    input lane_t ingress_all_report_w2,
    input lane_t ingress_all_report_w3,
    input lane_t ingress_all_report_w4,

    input logic                      regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    // Only limits, the account class and the short-sell bits are read from these rows.
    input instrument_row_t  tables_all_order_instrument_w2,
    input account_row_t     tables_all_order_account_w2,
    input report_products_t mul_all_report_products_w4,

    // ORDER TABLE
    input reservation_t otable_expo_order_reservation_l2,
    input reservation_t otable_expo_report_reject_l2,
    input reservation_t otable_expo_report_accept_l2,
    // verilator lint_on UNUSEDSIGNAL
    input logic         otable_expo_same_entry_l2,
    input release_t     otable_expo_release_l2,

    // BUCKET
    input  logic [TOKEN_WIDTH:0] kill_expo_refill_l1,
    output logic [TOD_WIDTH-1:0] expo_kill_bucket_time_w3,

    // DECISION
    input logic eval_expo_accept_l4,

    // Rows are narrower than the table data window.
    // verilator lint_off UNUSEDSIGNAL
    input logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,
    // verilator lint_on UNUSEDSIGNAL

    output exposure_flags_t                           expo_eval_flags_l3,
    output audit_figures_t                            expo_audit_order_figures_l5,
    output audit_figures_t                            expo_audit_report_figures_l5,
    output logic                                      expo_regs_read_valid_l5,
    output logic            [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_l5
);

  localparam int LANE_ORDER = 0;
  localparam int LANE_REPORT = 1;
  localparam int REJECT = 0;
  localparam int ACCEPT = 1;
  localparam logic [NOTIONAL_WIDTH-1:0] NOTIONAL_MAX = '1;

  // PHASE
  // verilator lint_off UNUSEDSIGNAL
  logic [PHASE_WIDTH-1:0] phase_count;  // the one-hot copy is used
  // verilator lint_on UNUSEDSIGNAL
  logic [     PHASES-1:0] phase;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase_q        (phase_count),
      .phase_one_hot_q(phase)
  );

  // LANE HELPERS
  // Each helper reads only the fields it names.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic account_access(lane_t lane);
    return lane.kind == EVENT_ACCESS && lane.access.table_id == TABLE_ACCOUNT_STATE;
  endfunction

  function automatic logic position_access(lane_t lane);
    return lane.kind == EVENT_ACCESS && lane.access.table_id == TABLE_POSITION;
  endfunction

  function automatic logic keyed_event(lane_t lane);
    return lane.kind == EVENT_ORDER || (lane.kind == EVENT_REPORT && !lane.framing_error
        && !lane.bad_field);
  endfunction

  function automatic logic reads_account(lane_t lane);
    return (keyed_event(lane) && lane.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)) ||
        account_access(lane);
  endfunction

  function automatic logic [ACCOUNT_INDEX_WIDTH-1:0] account_index(lane_t lane);
    if (lane.kind == EVENT_ACCESS) return lane.access.row[ACCOUNT_INDEX_WIDTH-1:0];
    return lane.account[ACCOUNT_INDEX_WIDTH-1:0];
  endfunction

  function automatic logic reads_position(lane_t lane);
    return keyed_event(lane) || position_access(lane);
  endfunction

  function automatic logic [POSITION_SET_WIDTH-1:0] position_set(lane_t lane);
    if (lane.kind == EVENT_ACCESS) return lane.access.row[POSITION_SET_WIDTH-1:0];
    return position_set_hash(lane.account, lane.instrument);
  endfunction

  function automatic logic [KEY_WIDTH-1:0] position_key(lane_t lane);
    return {lane.account, lane.instrument};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  lane_t [LANES-1:0] lane_w2;
  lane_t [LANES-1:0] lane_w3;
  lane_t [LANES-1:0] lane_w4;
  logic [LANES-1:0] position_read_w2;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] position_set_w2;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] position_set_w3;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] position_set_w4;
  logic [LANES-1:0][KEY_WIDTH-1:0] position_key_w2;
  logic [LANES-1:0][KEY_WIDTH-1:0] position_key_w3;
  logic [LANES-1:0] position_named_w2;
  logic [LANES-1:0] position_named_w3;
  logic [LANES-1:0] position_named_w4;
  logic [LANES-1:0][WAY_WIDTH-1:0] access_way_w2;
  logic [LANES-1:0][WAY_WIDTH-1:0] access_way_w3;
  logic [LANES-1:0][WAY_WIDTH-1:0] access_way_w4;
  logic [LANES-1:0] account_read_w2;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] account_index_w2;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] account_index_w3;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] account_index_w4;

  assign lane_w2 = {ingress_all_report_w2, ingress_all_order_w2};
  assign lane_w3 = {ingress_all_report_w3, ingress_all_order_w3};
  assign lane_w4 = {ingress_all_report_w4, ingress_all_order_w4};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      position_read_w2[lane]  = reads_position(lane_w2[lane]);
      position_set_w2[lane]   = position_set(lane_w2[lane]);
      position_set_w3[lane]   = position_set(lane_w3[lane]);
      position_set_w4[lane]   = position_set(lane_w4[lane]);
      position_key_w2[lane]   = position_key(lane_w2[lane]);
      position_key_w3[lane]   = position_key(lane_w3[lane]);
      position_named_w2[lane] = position_access(lane_w2[lane]);
      position_named_w3[lane] = position_access(lane_w3[lane]);
      position_named_w4[lane] = position_access(lane_w4[lane]);
      access_way_w2[lane]     = lane_w2[lane].access.way;
      access_way_w3[lane]     = lane_w3[lane].access.way;
      access_way_w4[lane]     = lane_w4[lane].access.way;
      account_read_w2[lane]   = reads_account(lane_w2[lane]);
      account_index_w2[lane]  = account_index(lane_w2[lane]);
      account_index_w3[lane]  = account_index(lane_w3[lane]);
      account_index_w4[lane]  = account_index(lane_w4[lane]);
    end
  end

  // ACCOUNT LIMITS
  // The configuration rows hold only through round W+2, so the loop keeps its own copy.
  logic [NOTIONAL_WIDTH-1:0] credit_limit_w3;
  logic [NOTIONAL_WIDTH-1:0] credit_limit_w4;
  logic [POSITION_WIDTH-1:0] long_limit_w3;
  logic [POSITION_WIDTH-1:0] long_limit_w4;
  logic [POSITION_WIDTH-1:0] short_limit_w3;
  logic [POSITION_WIDTH-1:0] short_limit_w4;
  logic [BURST_WIDTH-1:0] burst_w3;
  logic [BURST_WIDTH-1:0] burst_w4;
  logic [BURST_WIDTH-1:0] burst_less_one_w4;
  logic burst_zero_w4;
  logic short_sell_restricted_w3;
  logic short_sell_restricted_w4;

  always_ff @(posedge clk) begin
    if (phase[3] && ingress_all_order_w2.kind == EVENT_ORDER) begin
      credit_limit_w3 <= tables_all_order_account_w2.credit_limit;
      long_limit_w3 <= tables_all_order_account_w2.long_limit;
      short_limit_w3 <= tables_all_order_account_w2.short_limit;
      burst_w3 <= tables_all_order_account_w2.burst;
      short_sell_restricted_w3 <= tables_all_order_instrument_w2.short_sell_restricted[
          tables_all_order_account_w2.account_class];
    end
    if (phase[3] && ingress_all_order_w3.kind == EVENT_ORDER) begin
      credit_limit_w4          <= credit_limit_w3;
      // A limit beyond the range of net is taken at the range's end, 2^47 - 1 long and 2^47
      // short, so that the fills of accepted orders never take net past it. The account row
      // keeps the value written.
      long_limit_w4            <= long_limit_w3 > POSITION_MAX ? POSITION_MAX : long_limit_w3;
      short_limit_w4           <= short_limit_w3 > POSITION_MIN ? POSITION_MIN : short_limit_w3;
      burst_w4                 <= burst_w3;
      burst_less_one_w4        <= burst_w3 - 1'b1;
      burst_zero_w4            <= burst_w3 == '0;
      short_sell_restricted_w4 <= short_sell_restricted_w3;
    end
  end

  // ROUND OF THE LOOP, L1 to L3
  // The round's event decode is taken from the lane records at the end of W+3, so no compare of
  // lane fields sits in front of the select trees of the sums. The flags match the W+4 records in
  // every cycle, because both move only at the window end.
  typedef struct packed {
    logic report_first;
    logic order_new;
    logic order_replace;
    logic writes_bucket;
    logic report_event;
    logic fill;
    logic report_account_write;
    logic report_position_write;
    logic same_account;
    logic same_position;
    logic same_position_set;
  } round_flags_t;

  function automatic round_flags_t decode_round(lane_t order, lane_t report,
                                                logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] index,
                                                logic [LANES-1:0][POSITION_SET_WIDTH-1:0] set);
    round_flags_t flags;
    logic order_present;
    flags.report_first =
        report_goes_first(order.kind, order.arrival_phase, report.kind, report.arrival_phase);
    order_present = order.kind == EVENT_ORDER;
    flags.order_new = order_present && order.event_type == ORDER_NEW;
    flags.order_replace = order_present && order.event_type == ORDER_REPLACE;
    flags.writes_bucket = uses_buckets(order) && order.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS);
    flags.report_event = keyed_event(report) && report.kind == EVENT_REPORT;
    flags.fill = flags.report_event && (report.event_type == REPORT_PARTIAL_FILL
        || report.event_type == REPORT_FULL_FILL);
    flags.report_account_write = account_access(report) && report.access.write;
    flags.report_position_write = position_access(report) && report.access.write;
    flags.same_account = reads_account(order) && reads_account(report) &&
        index[LANE_ORDER] == index[LANE_REPORT];
    flags.same_position = order_present && flags.report_event
        && order.account == report.account && order.instrument == report.instrument;
    flags.same_position_set = set[LANE_ORDER] == set[LANE_REPORT];
    return flags;
  endfunction

  round_flags_t round_reset;
  round_flags_t round_next;
  round_flags_t round_q;

  assign round_reset = decode_round(LANE_IDLE, LANE_IDLE, '0, '0);
  assign round_next = decode_round(
      ingress_all_order_w3, ingress_all_report_w3, account_index_w3, position_set_w3
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_q <= round_reset;
    end else if (phase[3]) begin
      round_q <= round_next;
    end
  end

  logic order_moves;

  assign order_moves = round_q.order_new || round_q.order_replace;

  // Every sum of the order's image in erd_position_check takes its own copy of these two flags.
  // Each copy has a process of its own and is kept, so that synthesis does not merge them.
  logic [ORDER_IMAGE_SUMS-1:0] order_moves_copy_q;
  logic [ORDER_IMAGE_SUMS-1:0] report_into_order_copy_q;

  for (genvar copy = 0; copy < ORDER_IMAGE_SUMS; copy++) begin : g_round_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_moves_copy_q[copy] <= round_reset.order_new || round_reset.order_replace;
        report_into_order_copy_q[copy] <= round_reset.report_first && round_reset.same_position;
      end else if (phase[3]) begin
        order_moves_copy_q[copy] <= round_next.order_new || round_next.order_replace;
        report_into_order_copy_q[copy] <= round_next.report_first && round_next.same_position;
      end
    end
  end

  // Only a replace takes over the starting point of a report on its entry. A cancel moves no
  // reservation, so the report's change stays in the order's images.
  logic same_entry;

  assign same_entry = otable_expo_same_entry_l2 && round_q.order_replace;

  // TABLES
  position_entry_t [LANES-1:0] position_l1;
  logic [LANES-1:0] position_found_l1;
  logic [LANES-1:0][WAY_WIDTH-1:0] position_way_l1;
  logic [LANES-1:0][WAYS-1:0] position_valid_l1;
  account_state_t [LANES-1:0] account_l1;

  position_entry_t position_order_image;
  logic position_order_writes;
  logic [WAY_WIDTH-1:0] position_order_way;
  position_entry_t [OUTCOMES-1:0] position_report_image;
  logic [OUTCOMES-1:0] position_report_writes;
  logic [OUTCOMES-1:0][WAY_WIDTH-1:0] position_report_way;
  account_state_t [LANES-1:0][OUTCOMES-1:0] account_image;
  logic [LANES-1:0][OUTCOMES-1:0] account_image_writes;

  position_entry_t position_order_image_q;
  position_entry_t [OUTCOMES-1:0] position_report_image_q;
  account_state_t [LANES-1:0][OUTCOMES-1:0] account_image_q;

  erd_position_table u_position_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .phase          (phase),
      .init_active    (regs_all_init_active_q),
      .init_row       (regs_all_init_row_q),
      .read_valid_w2  (position_read_w2),
      .read_set_w2    (position_set_w2),
      .read_key_w2    (position_key_w2),
      .read_named_w2  (position_named_w2),
      .read_way_w2    (access_way_w2),
      .lookup_set_w3  (position_set_w3),
      .lookup_key_w3  (position_key_w3),
      .lookup_named_w3(position_named_w3),
      .lookup_way_w3  (access_way_w3),
      .round_named_l0 (position_named_w4),
      .round_way_l0   (access_way_w4),
      .round_set      (position_set_w4),
      .report_first   (round_q.report_first),
      .entry_l1       (position_l1),
      .found_l1       (position_found_l1),
      .way_l1         (position_way_l1),
      .valid_l1       (position_valid_l1),
      .order_image    (position_order_image),
      .order_writes   (position_order_writes),
      .order_way      (position_order_way),
      .report_image   (position_report_image),
      .report_writes  (position_report_writes),
      .report_way     (position_report_way),
      .next_key_w3    (position_key_w3),
      .next_set_w3    (position_set_w3),
      .decision_l4    (eval_expo_accept_l4),
      .order_image_l4 (position_order_image_q),
      .report_image_l4(position_report_image_q)
  );

  erd_account_state u_account_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .phase               (phase),
      .init_active         (regs_all_init_active_q),
      .init_row            (regs_all_init_row_q),
      .read_valid_w2       (account_read_w2),
      .read_index_w2       (account_index_w2),
      .lookup_index_w3     (account_index_w3),
      .order_bucket_time_w3(expo_kill_bucket_time_w3),
      .round_index         (account_index_w4),
      .report_first        (round_q.report_first),
      .row_l1              (account_l1),
      .image               (account_image),
      .image_writes        (account_image_writes),
      .next_index_w3       (account_index_w3),
      .decision_l4         (eval_expo_accept_l4),
      .image_l4            (account_image_q)
  );

  // WRITTEN ROWS OF A REGISTER ACCESS
  position_entry_t write_position;
  account_state_t  write_account;

  assign write_position = regs_state_write_row_q[POSITION_ENTRY_WIDTH-1:0];
  assign write_account  = regs_state_write_row_q[ACCOUNT_STATE_WIDTH-1:0];

  // A register write first on the order's account is the order's starting row.
  // verilator lint_off UNUSEDSIGNAL
  account_state_t order_account_base;  // bucket level and open notional are read
  // verilator lint_on UNUSEDSIGNAL

  assign order_account_base = round_q.report_first && round_q.same_account
      && round_q.report_account_write ? write_account : account_l1[LANE_ORDER];

  // L1: EXECUTED NOTIONAL AND BUCKET
  // A fill adds its executed notional, saturating at 2^96 - 1.
  logic [NOTIONAL_WIDTH-1:0] executed_sum;
  logic executed_carry;
  logic [NOTIONAL_WIDTH-1:0] executed_fill_q;
  logic [TOKEN_WIDTH-1:0] level_before;
  logic [TOKEN_WIDTH-1:0] level_kept;
  logic [TOKEN_WIDTH-1:0] level_taken;
  logic rate_low;
  logic [TOKEN_WIDTH-1:0] level_kept_q;
  logic [TOKEN_WIDTH-1:0] level_taken_q;
  logic rate_low_q;

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_executed_sum (
      .a        (account_l1[LANE_REPORT].executed_notional),
      .b        (mul_all_report_products_w4.executed_notional),
      .carry_in (1'b0),
      .sum      (executed_sum),
      .carry_out(executed_carry)
  );

  assign level_before = order_account_base.bucket_level;

  erd_bucket_update u_bucket_update (
      .level         (level_before),
      .refill        (kill_expo_refill_l1),
      .burst         (burst_w4),
      .burst_less_one(burst_less_one_w4),
      .burst_zero    (burst_zero_w4),
      .level_kept    (level_kept),
      .level_taken   (level_taken),
      .rate_low      (rate_low)
  );

  always_ff @(posedge clk) begin
    if (phase[1]) begin
      executed_fill_q <= executed_carry ? NOTIONAL_MAX : executed_sum;
      level_kept_q    <= level_kept;
      level_taken_q   <= level_taken;
      rate_low_q      <= rate_low;
    end
  end

  // L2: SUMS
  reservation_t [OUTCOMES-1:0] report_change;
  position_entry_t order_position_base;
  logic [NOTIONAL_WIDTH-1:0] order_executed;

  assign report_change = {otable_expo_report_accept_l2, otable_expo_report_reject_l2};

  // A register write first on the order's position way is the order's starting row.
  always_comb begin
    order_position_base = position_l1[LANE_ORDER];
    if (round_q.report_first && round_q.report_position_write && round_q.same_position_set
        && position_found_l1[LANE_ORDER]
        && position_way_l1[LANE_REPORT] == position_way_l1[LANE_ORDER]) begin
      order_position_base = write_position;
    end
  end

  assign order_executed = round_q.report_first && round_q.same_account && round_q.fill
      && report_change[REJECT].applies ? executed_fill_q : account_l1[LANE_ORDER].executed_notional;

  logic signed [POSITION_WIDTH-1:0] order_net;
  logic [POSITION_WIDTH-1:0] order_open_buy;
  logic [POSITION_WIDTH-1:0] order_open_sell;
  logic signed [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_net;
  logic [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_buy;
  logic [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_sell;
  logic long_over;
  logic short_over;
  logic short_positive;

  erd_position_check u_position_check (
      .order_base            (order_position_base),
      .report_base           (position_l1[LANE_REPORT]),
      .order_change          (otable_expo_order_reservation_l2),
      .report_change         (report_change),
      .fill_quantity         (ingress_all_report_w4.quantity),
      .fill                  (round_q.fill),
      .order_moves           (order_moves),
      .report_first          (round_q.report_first),
      .same_position         (round_q.same_position),
      .same_entry            (same_entry),
      .order_moves_copy      (order_moves_copy_q),
      .report_into_order_copy(report_into_order_copy_q),
      .long_limit            (long_limit_w4),
      .short_limit           (short_limit_w4),
      .order_net             (order_net),
      .order_open_buy        (order_open_buy),
      .order_open_sell       (order_open_sell),
      .report_net            (report_net),
      .report_open_buy       (report_open_buy),
      .report_open_sell      (report_open_sell),
      .long_over             (long_over),
      .short_over            (short_over),
      .short_positive        (short_positive)
  );

  logic [NOTIONAL_WIDTH-1:0] order_open_low;
  logic [NOTIONAL_WIDTH-1:0] order_open_high;
  logic [OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_low;
  logic [OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_high;
  logic order_floor_wins;
  logic [OUTCOMES-1:0] report_floor_wins;
  logic [1:0] credit_over_limit;
  logic [1:0] credit_overflow;

  erd_credit_check u_credit_check (
      .order_open       (order_account_base.open_notional),
      .order_executed   (order_executed),
      .report_open      (account_l1[LANE_REPORT].open_notional),
      .credit_limit     (credit_limit_w4),
      .order_change     (otable_expo_order_reservation_l2),
      .report_change    (report_change),
      .fill_release     (otable_expo_release_l2),
      .order_moves      (order_moves),
      .report_first     (round_q.report_first),
      .same_account     (round_q.same_account && !round_q.report_account_write),
      .same_entry       (same_entry),
      .order_open_low   (order_open_low),
      .order_open_high  (order_open_high),
      .report_open_low  (report_open_low),
      .report_open_high (report_open_high),
      .order_floor_wins (order_floor_wins),
      .report_floor_wins(report_floor_wins),
      .credit_over_limit(credit_over_limit),
      .credit_overflow  (credit_overflow)
  );

  // L2 REGISTERS
  logic signed [POSITION_WIDTH-1:0] order_net_q;
  logic [POSITION_WIDTH-1:0] order_open_buy_q;
  logic [POSITION_WIDTH-1:0] order_open_sell_q;
  logic signed [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_net_q;
  logic [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_buy_q;
  logic [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_sell_q;
  logic long_over_q;
  logic short_over_q;
  logic short_positive_q;
  logic [NOTIONAL_WIDTH-1:0] order_open_low_q;
  logic [NOTIONAL_WIDTH-1:0] order_open_high_q;
  logic [OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_low_q;
  logic [OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_high_q;
  logic order_floor_wins_q;
  logic [OUTCOMES-1:0] report_floor_wins_q;
  logic [1:0] credit_over_limit_q;
  logic [1:0] credit_overflow_q;

  always_ff @(posedge clk) begin
    if (phase[2]) begin
      order_net_q         <= order_net;
      order_open_buy_q    <= order_open_buy;
      order_open_sell_q   <= order_open_sell;
      report_net_q        <= report_net;
      report_open_buy_q   <= report_open_buy;
      report_open_sell_q  <= report_open_sell;
      long_over_q         <= long_over;
      short_over_q        <= short_over;
      short_positive_q    <= short_positive;
      order_open_low_q    <= order_open_low;
      order_open_high_q   <= order_open_high;
      report_open_low_q   <= report_open_low;
      report_open_high_q  <= report_open_high;
      order_floor_wins_q  <= order_floor_wins;
      report_floor_wins_q <= report_floor_wins;
      credit_over_limit_q <= credit_over_limit;
      credit_overflow_q   <= credit_overflow;
    end
  end

  // L3: IMAGES AND FLAGS
  exposure_flags_t order_flags;
  logic order_found;
  logic order_position_room;

  erd_exposure_update u_exposure_update (
      .order_lane            (ingress_all_order_w4),
      .report_lane           (ingress_all_report_w4),
      .report_first          (round_q.report_first),
      .order_moves           (order_moves),
      .writes_bucket         (round_q.writes_bucket),
      .report_event          (round_q.report_event),
      .fill                  (round_q.fill),
      .report_account_write  (round_q.report_account_write),
      .report_position_write (round_q.report_position_write),
      .same_account          (round_q.same_account),
      .same_position         (round_q.same_position),
      .same_position_set     (round_q.same_position_set),
      .same_entry            (same_entry),
      .order_change          (otable_expo_order_reservation_l2),
      .report_change         (report_change),
      .position_found        (position_found_l1),
      .position_way          (position_way_l1),
      .position_valid        (position_valid_l1),
      .account               (account_l1),
      .write_position        (write_position),
      .write_account         (write_account),
      .executed_fill         (executed_fill_q),
      .level_kept            (level_kept_q),
      .level_taken           (level_taken_q),
      .order_net             (order_net_q),
      .order_open_buy        (order_open_buy_q),
      .order_open_sell       (order_open_sell_q),
      .report_net            (report_net_q),
      .report_open_buy       (report_open_buy_q),
      .report_open_sell      (report_open_sell_q),
      .order_open_low        (order_open_low_q),
      .order_open_high       (order_open_high_q),
      .report_open_low       (report_open_low_q),
      .report_open_high      (report_open_high_q),
      .order_floor_wins      (order_floor_wins_q),
      .report_floor_wins     (report_floor_wins_q),
      .position_order_image  (position_order_image),
      .position_order_writes (position_order_writes),
      .position_order_way    (position_order_way),
      .position_report_image (position_report_image),
      .position_report_writes(position_report_writes),
      .position_report_way   (position_report_way),
      .account_image         (account_image),
      .account_image_writes  (account_image_writes),
      .order_found           (order_found),
      .order_position_room   (order_position_room)
  );

  // Replaces are checked only on a positive delta. The notional delta after a fill of the same
  // entry is known only from the floor compare.
  logic checked_position;
  logic checked_credit;
  logic two_sums;
  logic order_sell;

  assign order_sell = otable_expo_order_reservation_l2.sell;
  assign checked_position = round_q.order_new
      || (round_q.order_replace && otable_expo_order_reservation_l2.quantity_increase);
  assign checked_credit = round_q.order_new || (round_q.order_replace
      && (otable_expo_order_reservation_l2.notional_release ? order_floor_wins_q
                                                            : otable_expo_order_reservation_l2.notional_increase));
  assign two_sums = (same_entry && otable_expo_order_reservation_l2.notional_floored)
      || (round_q.report_first && round_q.same_account && !same_entry
          && report_change[REJECT].applies && report_change[REJECT].notional_floored);

  always_comb begin
    order_flags = '0;
    order_flags.set_full = round_q.order_new && !order_found && !order_position_room;
    order_flags.short_sell_restricted = checked_position && order_sell && short_sell_restricted_w4
        && short_positive_q;
    order_flags.long_limit = checked_position && !order_sell && long_over_q;
    order_flags.short_limit = checked_position && order_sell && short_over_q;
    order_flags.credit_overflow = checked_credit
        && (credit_overflow_q[0] || (two_sums && credit_overflow_q[1]));
    order_flags.credit_limit = checked_credit
        && (credit_over_limit_q[0] || (two_sums && credit_over_limit_q[1]));
    order_flags.account_rate = order_moves && rate_low_q;
  end

  assign expo_eval_flags_l3 = order_flags;

  // ROUND RECORD FOR L4
  logic report_first_q;
  logic same_account_q;
  logic same_position_q;
  logic order_sell_q;
  logic report_sell_q;
  logic [OUTCOMES-1:0] report_sell_outcome_q;
  logic access_read_q;
  logic access_account_q;
  logic order_position_same_way_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_first_q  <= 1'b0;
      same_account_q  <= 1'b0;
      same_position_q <= 1'b0;
      access_read_q   <= 1'b0;
    end else if (phase[3]) begin
      report_first_q <= round_q.report_first;
      same_account_q <= round_q.same_account;
      same_position_q <= round_q.same_position;
      access_read_q   <= ingress_all_report_w4.kind == EVENT_ACCESS
          && !ingress_all_report_w4.access.write
          && (account_access(
          ingress_all_report_w4
      ) || position_access(
          ingress_all_report_w4
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (phase[3]) begin
      order_sell_q <= order_sell;
      report_sell_outcome_q <= {report_change[ACCEPT].sell, report_change[REJECT].sell};
      access_account_q <= account_access(ingress_all_report_w4);
      order_position_same_way_q <= order_moves && round_q.same_position_set
          && position_order_way == ingress_all_report_w4.access.way;
    end
  end

  // FIGURES, L4
  // The order's starting row is its reject image, and the report's is the order's image of the
  // decided outcome when the order came first on the same row.
  logic decision;
  account_state_t order_account_before;
  account_state_t order_account_after;
  account_state_t report_account_before;
  account_state_t report_account_after;
  position_entry_t order_position_before;
  position_entry_t order_position_after;
  position_entry_t report_position_before;
  position_entry_t report_position_after;
  audit_figures_t order_figures;
  audit_figures_t report_figures;

  assign decision = eval_expo_accept_l4;
  assign report_sell_q = report_sell_outcome_q[decision];

  always_comb begin
    order_account_before = account_image_q[LANE_ORDER][REJECT];
    order_account_after = account_image_q[LANE_ORDER][decision];
    order_position_before = report_first_q && same_position_q
        ? position_report_image_q[REJECT] : position_l1[LANE_ORDER];
    order_position_after = decision ? position_order_image_q : order_position_before;

    report_account_before = account_l1[LANE_REPORT];
    if (!report_first_q && same_account_q) report_account_before = order_account_after;
    report_account_after   = account_image_q[LANE_REPORT][decision];
    report_position_before = position_l1[LANE_REPORT];
    if (!report_first_q && same_position_q && decision)
      report_position_before = order_position_after;
    report_position_after = position_report_image_q[decision];
  end

  erd_exposure_figures u_order_figures (
      .sell           (order_sell_q),
      .position_before(order_position_before),
      .position_after (order_position_after),
      .account_before (order_account_before),
      .account_after  (order_account_after),
      .figures        (order_figures)
  );

  erd_exposure_figures u_report_figures (
      .sell           (report_sell_q),
      .position_before(report_position_before),
      .position_after (report_position_after),
      .account_before (report_account_before),
      .account_after  (report_account_after),
      .figures        (report_figures)
  );

  always_ff @(posedge clk) begin
    if (phase[0]) begin
      expo_audit_order_figures_l5  <= order_figures;
      expo_audit_report_figures_l5 <= report_figures;
    end
  end

  // REGISTER READS, L5
  // A read sees the order of the round when the order came first on the same row.
  logic [ACCOUNT_STATE_WIDTH-1:0] read_row;

  always_comb begin
    if (access_account_q) begin
      read_row = report_account_before;
    end else if (!report_first_q && order_position_same_way_q && decision) begin
      read_row = ACCOUNT_STATE_WIDTH'(position_order_image_q);
    end else begin
      read_row = ACCOUNT_STATE_WIDTH'(position_l1[LANE_REPORT]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expo_regs_read_valid_l5 <= 1'b0;
    else expo_regs_read_valid_l5 <= phase[0] && access_read_q;
  end

  always_ff @(posedge clk) begin
    if (phase[0]) expo_regs_read_row_l5 <= read_row;
  end

endmodule
