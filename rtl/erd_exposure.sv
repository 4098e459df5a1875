// Position and credit exposure loop with the account token bucket.
module erd_exposure
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  [PHASE_WIDTH-1:0] ingress_all_phase_q,
    input lane_t                   ingress_all_order_w1,
    input lane_t                   ingress_all_report_w1,

    input logic                      regs_all_init_active_q,
    input logic [INIT_ROW_WIDTH-1:0] regs_all_init_row_q,

    // Only limits, the account class and its short-sell bit, the order notional and the executed
    // notional are read from these rows.
    // verilator lint_off UNUSEDSIGNAL
    input instrument_row_t                  tables_all_order_instrument_w2,
    input account_row_t                     tables_all_order_account_w2,
    input order_products_t                  mul_all_order_products_w4,
    input report_products_t                 mul_all_report_products_w4,
    // verilator lint_on UNUSEDSIGNAL
    input logic             [TOKEN_WIDTH:0] kill_expo_refill_w4,

    input logic  eval_all_apply_valid_a0,
    input logic  eval_all_apply_report_a0,
    input lane_t eval_all_apply_event_a0,
    input logic  eval_all_apply_valid_a1,
    input logic  eval_all_apply_report_a1,
    // verilator lint_off UNUSEDSIGNAL
    input lane_t eval_all_apply_event_a1,   // keys, kind and time of day only
    // verilator lint_on UNUSEDSIGNAL
    input logic  eval_all_apply_accept_a1,

    input logic         otable_expo_hit_a0,
    input order_entry_t otable_expo_old_entry_a0,
    input order_entry_t otable_expo_new_entry_a0,

    // verilator lint_off UNUSEDSIGNAL
    input logic [TABLE_DATA_WORDS*32-1:0] regs_state_write_row_q,  // rows are narrower than the window
    // verilator lint_on UNUSEDSIGNAL

    output exposure_flags_t                           expo_eval_flags_a1,
    output logic            [          TOD_WIDTH-1:0] expo_kill_bucket_time_w3,
    output logic                                      expo_audit_valid_a2,
    output audit_figures_t                            expo_audit_figures_a2,
    output logic                                      expo_regs_read_valid_a1,
    output logic            [ACCOUNT_STATE_WIDTH-1:0] expo_regs_read_row_a1
);

  localparam int LANES = 2;
  localparam int LANE_ORDER = 0;
  localparam int LANE_REPORT = 1;

  localparam logic [NOTIONAL_WIDTH-1:0] NOTIONAL_MAX = '1;

  logic window_end;

  assign window_end = ingress_all_phase_q == PHASE_REPORT_WRITE;

  // LANE STAGES
  // Lane records are only seen in W+1, so keys and indices for the W+2 read are kept here.
  lane_t [LANES-1:0] lane_w1;
  event_kind_e [LANES-1:0] lane_kind_w2;
  event_kind_e [LANES-1:0] lane_kind_w3;
  logic [LANES-1:0][PHASE_WIDTH-1:0] lane_phase_w2;
  logic [LANES-1:0][PHASE_WIDTH-1:0] lane_phase_w3;

  logic [LANES-1:0] position_read_w1;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] position_set_w1;
  logic [LANES-1:0] position_forced_w1;
  logic [LANES-1:0] account_read_w1;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] account_index_w1;

  logic [LANES-1:0] position_read_w2;
  logic [LANES-1:0][POSITION_SET_WIDTH-1:0] position_set_w2;
  logic [LANES-1:0][ACCOUNT_FIELD_WIDTH-1:0] position_account_w2;
  logic [LANES-1:0][INSTRUMENT_FIELD_WIDTH-1:0] position_instrument_w2;
  logic [LANES-1:0] position_forced_w2;
  logic [LANES-1:0][WAY_WIDTH-1:0] position_way_w2;
  logic [LANES-1:0] account_read_w2;
  logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] account_index_w2;

  assign lane_w1[LANE_ORDER]  = ingress_all_order_w1;
  assign lane_w1[LANE_REPORT] = ingress_all_report_w1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic access;
      access = lane_w1[lane].kind == EVENT_ACCESS;
      position_forced_w1[lane] = access && lane_w1[lane].access.table_id == TABLE_POSITION;
      position_read_w1[lane] = lane_w1[lane].kind == EVENT_ORDER
          || lane_w1[lane].kind == EVENT_REPORT || position_forced_w1[lane];
      position_set_w1[lane] = access ? lane_w1[lane].access.row[POSITION_SET_WIDTH-1:0]
          : position_set_hash(lane_w1[lane].account, lane_w1[lane].instrument);
      account_read_w1[lane] = lane_w1[lane].kind == EVENT_ORDER
          || lane_w1[lane].kind == EVENT_REPORT
          || access && lane_w1[lane].access.table_id == TABLE_ACCOUNT_STATE;
      account_index_w1[lane] = access ? lane_w1[lane].access.row[ACCOUNT_INDEX_WIDTH-1:0]
          : lane_w1[lane].account[ACCOUNT_INDEX_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_kind_w2     <= {LANES{EVENT_NONE}};
      lane_kind_w3     <= {LANES{EVENT_NONE}};
      position_read_w2 <= '0;
      account_read_w2  <= '0;
    end else if (window_end) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_kind_w2[lane] <= lane_w1[lane].kind;
      end
      lane_kind_w3     <= lane_kind_w2;
      position_read_w2 <= position_read_w1;
      account_read_w2  <= account_read_w1;
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_phase_w2[lane]          <= lane_w1[lane].arrival_phase;
        position_account_w2[lane]    <= lane_w1[lane].account;
        position_instrument_w2[lane] <= lane_w1[lane].instrument;
        position_way_w2[lane]        <= lane_w1[lane].access.way;
      end
      lane_phase_w3      <= lane_phase_w2;
      position_set_w2    <= position_set_w1;
      position_forced_w2 <= position_forced_w1;
      account_index_w2   <= account_index_w1;
    end
  end

  // SUB-SLOT ORDER
  // The earlier arrival takes sub-slot A, a report-lane event on a tie, a lone event always.
  logic first_report_w3;
  logic first_report_w4;

  assign first_report_w3 = lane_kind_w3[LANE_REPORT] != EVENT_NONE
      && (lane_kind_w3[LANE_ORDER] == EVENT_NONE
          || lane_phase_w3[LANE_REPORT] <= lane_phase_w3[LANE_ORDER]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_report_w4 <= 1'b0;
    end else if (window_end) begin
      first_report_w4 <= first_report_w3;
    end
  end

  // ACCOUNT LIMITS
  // The config rows hold only through W+2, so the loop keeps its own copy.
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
  logic limits_load_w2;
  logic limits_load_w3;

  assign limits_load_w2 = window_end && lane_kind_w2[LANE_ORDER] == EVENT_ORDER;
  assign limits_load_w3 = window_end && lane_kind_w3[LANE_ORDER] == EVENT_ORDER;

  always_ff @(posedge clk) begin
    if (limits_load_w2) begin
      credit_limit_w3 <= tables_all_order_account_w2.credit_limit;
      long_limit_w3 <= tables_all_order_account_w2.long_limit;
      short_limit_w3 <= tables_all_order_account_w2.short_limit;
      burst_w3 <= tables_all_order_account_w2.burst;
      short_sell_restricted_w3 <= tables_all_order_instrument_w2.short_sell_restricted[
          tables_all_order_account_w2.account_class];
    end
    if (limits_load_w3) begin
      credit_limit_w4          <= credit_limit_w3;
      long_limit_w4            <= long_limit_w3;
      short_limit_w4           <= short_limit_w3;
      burst_w4                 <= burst_w3;
      burst_less_one_w4        <= burst_w3 - 1'b1;
      burst_zero_w4            <= burst_w3 == '0;
      short_sell_restricted_w4 <= short_sell_restricted_w3;
    end
  end

  // STATE TABLES
  // verilator lint_off UNUSEDSIGNAL
  lane_t event_a0;  // keys, type, quantity and access fields only
  // verilator lint_on UNUSEDSIGNAL
  logic access_a0;
  logic access_position_a0;
  logic access_account_a0;
  logic position_found_a0;
  logic position_free_a0;
  position_entry_t position_row_a0;
  account_state_t account_row_a0;

  logic push_position_a1;
  logic push_account_a1;
  position_entry_t post_position_a1;
  account_state_t post_account_a1;
  // verilator lint_off UNUSEDSIGNAL
  position_entry_t position_image_q;  // position fields only, for the audit figures
  account_state_t account_image_q;  // notionals only, for the audit figures
  // verilator lint_on UNUSEDSIGNAL

  assign event_a0 = eval_all_apply_event_a0;
  assign access_a0 = eval_all_apply_valid_a0 && eval_all_apply_report_a0
      && event_a0.kind == EVENT_ACCESS;
  assign access_position_a0 = access_a0 && event_a0.access.table_id == TABLE_POSITION;
  assign access_account_a0 = access_a0 && event_a0.access.table_id == TABLE_ACCOUNT_STATE;

  erd_position_table u_position_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .phase              (ingress_all_phase_q),
      .init_active        (regs_all_init_active_q),
      .init_row           (regs_all_init_row_q),
      .read_valid_w2      (position_read_w2),
      .read_set_w2        (position_set_w2),
      .read_account_w2    (position_account_w2),
      .read_instrument_w2 (position_instrument_w2),
      .read_forced_w2     (position_forced_w2),
      .read_way_w2        (position_way_w2),
      .first_report_w3    (first_report_w3),
      .first_report_w4    (first_report_w4),
      .apply_valid_a0     (eval_all_apply_valid_a0),
      .apply_report_a0    (eval_all_apply_report_a0),
      .apply_account_a0   (event_a0.account),
      .apply_instrument_a0(event_a0.instrument),
      .apply_forced_a0    (access_position_a0),
      .apply_way_a0       (event_a0.access.way),
      .entry_found_a0     (position_found_a0),
      .entry_free_a0      (position_free_a0),
      .entry_row_a0       (position_row_a0),
      .apply_valid_a1     (eval_all_apply_valid_a1),
      .apply_report_a1    (eval_all_apply_report_a1),
      .push_valid_a1      (push_position_a1),
      .post_row_a1        (post_position_a1),
      .image_q            (position_image_q)
  );

  erd_account_state u_account_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .phase               (ingress_all_phase_q),
      .init_active         (regs_all_init_active_q),
      .init_row            (regs_all_init_row_q),
      .read_valid_w2       (account_read_w2),
      .read_index_w2       (account_index_w2),
      .order_bucket_time_w3(expo_kill_bucket_time_w3),
      .first_report_w3     (first_report_w3),
      .first_report_w4     (first_report_w4),
      .apply_valid_a0      (eval_all_apply_valid_a0),
      .apply_report_a0     (eval_all_apply_report_a0),
      .row_a0              (account_row_a0),
      .apply_valid_a1      (eval_all_apply_valid_a1),
      .apply_report_a1     (eval_all_apply_report_a1),
      .push_valid_a1       (push_account_a1),
      .post_row_a1         (post_account_a1),
      .image_q             (account_image_q)
  );

  // A0 EVENT DECODE
  // verilator lint_off UNUSEDSIGNAL
  order_entry_t old_entry_a0;  // valid, side and reservation terms only
  order_entry_t new_entry_a0;  // valid, side and reservation terms only
  // verilator lint_on UNUSEDSIGNAL
  logic order_a0;
  logic checked_a0;
  logic new_a0;
  logic replace_a0;
  logic report_a0;
  logic fill_a0;
  logic writes_bucket_a0;
  logic sell_a0;
  logic order_sell_a0;

  assign old_entry_a0 = otable_expo_old_entry_a0;
  assign new_entry_a0 = otable_expo_new_entry_a0;
  assign order_a0 = eval_all_apply_valid_a0 && !eval_all_apply_report_a0
      && event_a0.kind == EVENT_ORDER;
  assign new_a0 = order_a0 && event_a0.event_type == ORDER_NEW;
  assign replace_a0 = order_a0 && event_a0.event_type == ORDER_REPLACE;
  assign checked_a0 = new_a0 || replace_a0;
  assign report_a0 = eval_all_apply_valid_a0 && eval_all_apply_report_a0
      && event_a0.kind == EVENT_REPORT && otable_expo_hit_a0;
  assign fill_a0 = report_a0 && (event_a0.event_type == REPORT_PARTIAL_FILL
      || event_a0.event_type == REPORT_FULL_FILL);
  // Only well-formed orders of an account in range refill and stamp its bucket.
  assign writes_bucket_a0 = event_a0.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
      && !event_a0.framing_error && !event_a0.bad_field;

  // The matched entry gives the side, else the order's own. The checks take a replace's side from
  // its entry and a new order's from its lane record, so they need nothing from the new entry image.
  assign sell_a0 = old_entry_a0.valid ? old_entry_a0.side : event_a0.side == SIDE_SELL;
  assign order_sell_a0 = replace_a0 ? old_entry_a0.side : event_a0.side == SIDE_SELL;

  // RESERVATIONS
  // Exact reservations of both images feed the post-image. A replace pending entry reserves the
  // larger of its live and requested terms. Cancels and unmatched reports move nothing.
  logic moves_a0;
  logic [QUANTITY_WIDTH-1:0] new_live_quantity;
  logic [QUANTITY_WIDTH-1:0] new_requested_quantity;
  logic [QUANTITY_WIDTH-1:0] old_live_quantity;
  logic [QUANTITY_WIDTH-1:0] old_requested_quantity;
  logic [NOTIONAL_WIDTH-1:0] new_live_notional;
  logic [NOTIONAL_WIDTH-1:0] new_requested_notional;
  logic [NOTIONAL_WIDTH-1:0] old_live_notional;
  logic [NOTIONAL_WIDTH-1:0] old_requested_notional;
  logic new_requested_above;
  logic old_requested_above;
  logic new_requested_notional_above;
  logic old_requested_notional_above;
  logic [QUANTITY_WIDTH-1:0] new_quantity_a0;
  logic [QUANTITY_WIDTH-1:0] old_quantity_a0;
  logic [NOTIONAL_WIDTH-1:0] new_notional_a0;
  logic [NOTIONAL_WIDTH-1:0] old_notional_a0;

  assign moves_a0 = checked_a0 || report_a0;

  always_comb begin
    logic new_counts;
    logic old_counts;
    logic new_pending;
    logic old_pending;
    new_counts = moves_a0 && new_entry_a0.valid;
    old_counts = moves_a0 && old_entry_a0.valid;
    new_pending = new_counts && new_entry_a0.replace_pending;
    old_pending = old_counts && old_entry_a0.replace_pending;
    new_live_quantity = new_counts ? new_entry_a0.live.leaves : '0;
    new_requested_quantity = new_pending ? new_entry_a0.requested.leaves : '0;
    old_live_quantity = old_counts ? old_entry_a0.live.leaves : '0;
    old_requested_quantity = old_pending ? old_entry_a0.requested.leaves : '0;
    new_live_notional = new_counts ? new_entry_a0.live.open_notional : '0;
    new_requested_notional = new_pending ? new_entry_a0.requested.open_notional : '0;
    old_live_notional = old_counts ? old_entry_a0.live.open_notional : '0;
    old_requested_notional = old_pending ? old_entry_a0.requested.open_notional : '0;
  end

  // verilator lint_off UNUSEDSIGNAL
  logic [QUANTITY_WIDTH-1:0] new_quantity_difference;  // only the carry out is used
  logic [QUANTITY_WIDTH-1:0] old_quantity_difference;  // only the carry out is used
  logic [NOTIONAL_WIDTH-1:0] new_notional_difference;  // only the carry out is used
  logic [NOTIONAL_WIDTH-1:0] old_notional_difference;  // only the carry out is used
  // verilator lint_on UNUSEDSIGNAL

  // requested + ~live carries out exactly when requested > live
  erd_prefix_add #(
      .WIDTH(QUANTITY_WIDTH)
  ) u_new_quantity_max (
      .a        (new_requested_quantity),
      .b        (~new_live_quantity),
      .carry_in (1'b0),
      .sum      (new_quantity_difference),
      .carry_out(new_requested_above)
  );

  erd_prefix_add #(
      .WIDTH(QUANTITY_WIDTH)
  ) u_old_quantity_max (
      .a        (old_requested_quantity),
      .b        (~old_live_quantity),
      .carry_in (1'b0),
      .sum      (old_quantity_difference),
      .carry_out(old_requested_above)
  );

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_new_notional_max (
      .a        (new_requested_notional),
      .b        (~new_live_notional),
      .carry_in (1'b0),
      .sum      (new_notional_difference),
      .carry_out(new_requested_notional_above)
  );

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_old_notional_max (
      .a        (old_requested_notional),
      .b        (~old_live_notional),
      .carry_in (1'b0),
      .sum      (old_notional_difference),
      .carry_out(old_requested_notional_above)
  );

  assign new_quantity_a0 = new_requested_above ? new_requested_quantity : new_live_quantity;
  assign old_quantity_a0 = old_requested_above ? old_requested_quantity : old_live_quantity;
  assign new_notional_a0 = new_requested_notional_above ? new_requested_notional
                                                        : new_live_notional;
  assign old_notional_a0 = old_requested_notional_above ? old_requested_notional
                                                        : old_live_notional;

  // CHECK OPERANDS
  // The checks see this order's quantity and notional against the live terms it replaces. That is
  // the exact reservation delta because an accepted replace keeps the live terms and an entry with a
  // replace pending rejects a second one before these flags count.
  logic [QUANTITY_WIDTH-1:0] check_new_quantity;
  logic [QUANTITY_WIDTH-1:0] check_old_quantity;
  logic [NOTIONAL_WIDTH-1:0] check_new_notional;
  logic [NOTIONAL_WIDTH-1:0] check_old_notional;
  logic replaced_live;

  assign replaced_live = replace_a0 && old_entry_a0.valid;
  assign check_new_quantity = event_a0.quantity;
  assign check_old_quantity = replaced_live ? old_entry_a0.live.leaves : '0;
  assign check_new_notional = mul_all_order_products_w4.notional;
  assign check_old_notional = replaced_live ? old_entry_a0.live.open_notional : '0;

  // POSITION CHECKS
  logic position_increase;
  logic long_over;
  logic short_over;
  logic short_positive;

  erd_position_check u_position_check (
      .net            (position_row_a0.net),
      .open_buy       (position_row_a0.open_buy),
      .open_sell      (position_row_a0.open_sell),
      .new_reservation(check_new_quantity),
      .old_reservation(check_old_quantity),
      .long_limit     (long_limit_w4),
      .short_limit    (short_limit_w4),
      .increase       (position_increase),
      .long_over      (long_over),
      .short_over     (short_over),
      .short_positive (short_positive)
  );

  // CREDIT CHECKS
  logic credit_increase;
  logic credit_over_limit;
  logic credit_overflow;

  erd_credit_check u_credit_check (
      .open_notional    (account_row_a0.open_notional),
      .executed_notional(account_row_a0.executed_notional),
      .new_reservation  (check_new_notional),
      .old_reservation  (check_old_notional),
      .credit_limit     (credit_limit_w4),
      .increase         (credit_increase),
      .over_limit       (credit_over_limit),
      .overflow         (credit_overflow)
  );

  // ACCOUNT BUCKET
  logic [TOKEN_WIDTH-1:0] level_kept_a0;
  logic [TOKEN_WIDTH-1:0] level_taken_a0;
  logic rate_low_a0;

  erd_bucket_update u_bucket_update (
      .level         (account_row_a0.bucket_level),
      .refill        (kill_expo_refill_w4),
      .burst         (burst_w4),
      .burst_less_one(burst_less_one_w4),
      .burst_zero    (burst_zero_w4),
      .level_kept    (level_kept_a0),
      .level_taken   (level_taken_a0),
      .rate_low      (rate_low_a0)
  );

  // EXECUTED NOTIONAL
  logic [NOTIONAL_WIDTH-1:0] executed_sum;
  logic executed_carry;
  logic [NOTIONAL_WIDTH-1:0] executed_a0;

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_executed_sum (
      .a        (account_row_a0.executed_notional),
      .b        (mul_all_report_products_w4.executed_notional),
      .carry_in (1'b0),
      .sum      (executed_sum),
      .carry_out(executed_carry)
  );

  assign executed_a0 = !fill_a0 ? account_row_a0.executed_notional
                     : executed_carry ? NOTIONAL_MAX : executed_sum;

  // FLAGS
  exposure_flags_t flags_a0;
  logic [QUANTITY_WIDTH-1:0] fill_quantity_a0;
  logic position_change_a0;

  // A replace is checked only on a positive delta, so one that lowers exposure always passes.
  logic position_checked;
  logic credit_checked;

  assign position_checked = new_a0 || replace_a0 && position_increase;
  assign credit_checked   = new_a0 || replace_a0 && credit_increase;

  always_comb begin
    flags_a0 = '0;
    flags_a0.set_full = new_a0 && !position_found_a0 && !position_free_a0;
    flags_a0.short_sell_restricted = position_checked && order_sell_a0 && short_sell_restricted_w4
        && short_positive;
    flags_a0.long_limit = position_checked && !order_sell_a0 && long_over;
    flags_a0.short_limit = position_checked && order_sell_a0 && short_over;
    flags_a0.credit_overflow = credit_checked && credit_overflow;
    flags_a0.credit_limit = credit_checked && credit_over_limit;
    flags_a0.account_rate = checked_a0 && rate_low_a0;
  end

  // A change needs a matched entry or a free way. A report finding neither loses its position move.
  assign fill_quantity_a0 = fill_a0 ? event_a0.quantity : '0;
  assign position_change_a0 = (new_quantity_a0 != old_quantity_a0 || fill_quantity_a0 != '0)
      && (position_found_a0 || position_free_a0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expo_eval_flags_a1 <= '0;
    end else begin
      expo_eval_flags_a1 <= flags_a0;
    end
  end

  // A0 TO A1
  position_entry_t pre_position_q;
  account_state_t pre_account_q;
  logic [QUANTITY_WIDTH-1:0] new_quantity_q;
  logic [QUANTITY_WIDTH-1:0] old_quantity_q;
  logic [NOTIONAL_WIDTH-1:0] new_notional_q;
  logic [NOTIONAL_WIDTH-1:0] old_notional_q;
  logic [QUANTITY_WIDTH-1:0] fill_quantity_q;
  logic [NOTIONAL_WIDTH-1:0] executed_q;
  logic [TOKEN_WIDTH-1:0] level_kept_q;
  logic [TOKEN_WIDTH-1:0] level_taken_q;
  logic sell_q;
  logic order_q;
  logic checked_q;
  logic report_q;
  logic writes_bucket_q;
  logic position_change_q;
  logic access_position_q;
  logic access_account_q;
  logic access_write_q;

  always_ff @(posedge clk) begin
    if (eval_all_apply_valid_a0) begin
      pre_position_q  <= position_row_a0;
      pre_account_q   <= account_row_a0;
      new_quantity_q  <= new_quantity_a0;
      old_quantity_q  <= old_quantity_a0;
      new_notional_q  <= new_notional_a0;
      old_notional_q  <= old_notional_a0;
      fill_quantity_q <= fill_quantity_a0;
      executed_q      <= executed_a0;
      level_kept_q    <= level_kept_a0;
      level_taken_q   <= level_taken_a0;
      sell_q          <= sell_a0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q           <= 1'b0;
      checked_q         <= 1'b0;
      report_q          <= 1'b0;
      writes_bucket_q   <= 1'b0;
      position_change_q <= 1'b0;
      access_position_q <= 1'b0;
      access_account_q  <= 1'b0;
      access_write_q    <= 1'b0;
    end else if (eval_all_apply_valid_a0) begin
      order_q           <= order_a0;
      checked_q         <= checked_a0;
      report_q          <= report_a0;
      writes_bucket_q   <= writes_bucket_a0;
      position_change_q <= position_change_a0;
      access_position_q <= access_position_a0;
      access_account_q  <= access_account_a0;
      access_write_q    <= event_a0.access.write;
    end
  end

  // A1 POST-IMAGES
  position_entry_t moved_position_a1;
  logic [NOTIONAL_WIDTH-1:0] open_notional_a1;

  erd_exposure_update u_exposure_update (
      .position_before     (pre_position_q),
      .account             (eval_all_apply_event_a1.account),
      .instrument          (eval_all_apply_event_a1.instrument),
      .sell                (sell_q),
      .new_quantity        (new_quantity_q),
      .old_quantity        (old_quantity_q),
      .fill_quantity       (fill_quantity_q),
      .position_after      (moved_position_a1),
      .open_notional_before(pre_account_q.open_notional),
      .new_notional        (new_notional_q),
      .old_notional        (old_notional_q),
      .open_notional_after (open_notional_a1)
  );

  // A1 DECISION
  // Checkpointed recovery (High-Performance Superscalar CPU: Microarchitecture Analysis and Design,
  // section 4.6): the pre-image is the checkpoint and goes forward on a reject. The bucket is the
  // exception, refilled and stamped by every order, with the token taken only on accept.
  logic accept_a1;
  logic order_moves_a1;
  logic access_write_position_a1;
  logic access_write_account_a1;
  logic take_token_a1;

  assign accept_a1 = eval_all_apply_accept_a1;
  assign order_moves_a1 = order_q && accept_a1;
  assign access_write_position_a1 = access_position_q && access_write_q;
  assign access_write_account_a1 = access_account_q && access_write_q;
  assign take_token_a1 = checked_q && accept_a1;

  assign push_position_a1 = eval_all_apply_valid_a1 && (access_write_position_a1
      || (order_moves_a1 || report_q) && position_change_q);
  assign push_account_a1 = eval_all_apply_valid_a1 && (access_write_account_a1
      || order_q && writes_bucket_q || report_q);

  always_comb begin
    if (access_write_position_a1) begin
      post_position_a1 = regs_state_write_row_q[POSITION_ENTRY_WIDTH-1:0];
    end else if ((order_moves_a1 || report_q) && position_change_q) begin
      post_position_a1 = moved_position_a1;
    end else begin
      post_position_a1 = pre_position_q;
    end
  end

  always_comb begin
    post_account_a1 = pre_account_q;
    if (access_write_account_a1) begin
      post_account_a1 = regs_state_write_row_q[ACCOUNT_STATE_WIDTH-1:0];
    end else if (order_q) begin
      if (writes_bucket_q) begin
        post_account_a1.bucket_time  = eval_all_apply_event_a1.tod;
        post_account_a1.bucket_level = take_token_a1 ? level_taken_q : level_kept_q;
      end
      if (accept_a1) post_account_a1.open_notional = open_notional_a1;
    end else if (report_q) begin
      post_account_a1.open_notional     = open_notional_a1;
      post_account_a1.executed_notional = executed_q;
    end
  end

  // REGISTER READS
  assign expo_regs_read_valid_a1 = eval_all_apply_valid_a1 && !access_write_q
      && (access_position_q || access_account_q);
  assign expo_regs_read_row_a1 = access_position_q ? ACCOUNT_STATE_WIDTH'(pre_position_q)
                                                   : pre_account_q;

  // AUDIT FIGURES
  // Figures are formed in the cycle after a1 from the checkpoint and post-image registers, which
  // both still hold this event, so the adds stay out of the loop cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expo_audit_valid_a2 <= 1'b0;
    end else begin
      expo_audit_valid_a2 <= eval_all_apply_valid_a1 && (eval_all_apply_event_a1.kind == EVENT_ORDER
          || eval_all_apply_event_a1.kind == EVENT_REPORT);
    end
  end

  erd_exposure_figures u_exposure_figures (
      .sell           (sell_q),
      .position_before(pre_position_q),
      .position_after (position_image_q),
      .account_before (pre_account_q),
      .account_after  (account_image_q),
      .figures        (expo_audit_figures_a2)
  );

endmodule
