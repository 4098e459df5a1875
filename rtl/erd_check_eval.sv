// Check evaluator: apply sub-slot schedule, reason priority and decide, and verdict release.
module erd_check_eval
  import erd_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic             [        PHASE_WIDTH-1:0] ingress_all_phase_q,
    input  logic             [  CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    input  lane_t                                      ingress_all_order_w2,
    input  lane_t                                      ingress_all_order_w3,
    input  lane_t                                      ingress_all_order_w4,
    input  lane_t                                      ingress_all_report_w4,
    input  instrument_row_t                            tables_all_order_instrument_w2,
    input  account_row_t                               tables_all_order_account_w2,
    input  ref_row_t                                   price_all_order_ref_w2,
    input  session_config_t  [           SESSIONS-1:0] regs_all_session_q,
    input  global_config_t                             regs_all_global_q,
    input  static_products_t                           mul_eval_checks_w4,
    input  order_products_t                            mul_all_order_products_w4,
    input  order_flags_t                               otable_eval_flags_a1,
    input  exposure_flags_t                            expo_eval_flags_a1,
    input  logic                                       kill_eval_session_rate_a1,
    output logic                                       eval_all_apply_valid_a0,
    output logic                                       eval_all_apply_report_a0,
    output lane_t                                      eval_all_apply_event_a0,
    output logic                                       eval_all_apply_valid_a1,
    output logic                                       eval_all_apply_report_a1,
    output lane_t                                      eval_all_apply_event_a1,
    output logic                                       eval_all_apply_accept_a1,
    output reason_e                                    eval_all_apply_reason_a1,
    output logic                                       verdict_valid,
    output logic                                       verdict_accept,
    output logic             [       REASON_WIDTH-1:0] verdict_reason,
    output logic             [SESSION_FIELD_WIDTH-1:0] verdict_session,
    output logic             [         COID_WIDTH-1:0] verdict_client_order_id,
    output logic             [     SEQUENCE_WIDTH-1:0] verdict_sequence
);

  localparam logic [PHASE_WIDTH-1:0] PHASE_A_FIRST = 2'd0;
  localparam logic [PHASE_WIDTH-1:0] PHASE_B_FIRST = 2'd2;

  // LOOP REASONS
  // The loop codes are consecutive from DUPLICATE, so a flag's position is its code offset.
  localparam int unsigned LOOP_REASONS = int'(REASON_ACCOUNT_RATE) - int'(REASON_DUPLICATE) + 1;

  function automatic int unsigned flag_of(reason_e reason);
    return int'(reason) - int'(REASON_DUPLICATE);
  endfunction

  function automatic logic [LOOP_REASONS-1:0] flag_set(reason_e reason);
    return LOOP_REASONS'(1) << flag_of(reason);
  endfunction

  // Flags that apply to each order type
  localparam logic [LOOP_REASONS-1:0] EXPOSURE_FLAGS = flag_set(
      REASON_SHORT_SELL_RESTRICTED
  ) | flag_set(
      REASON_LONG_LIMIT
  ) | flag_set(
      REASON_SHORT_LIMIT
  ) | flag_set(
      REASON_CREDIT_OVERFLOW
  ) | flag_set(
      REASON_CREDIT_LIMIT
  ) | flag_set(
      REASON_SESSION_RATE
  ) | flag_set(
      REASON_ACCOUNT_RATE
  );
  localparam logic [LOOP_REASONS-1:0] NEW_FLAGS = EXPOSURE_FLAGS | flag_set(
      REASON_DUPLICATE
  ) | flag_set(
      REASON_ORDER_SET_FULL
  ) | flag_set(
      REASON_POSITION_SET_FULL
  );
  localparam logic [LOOP_REASONS-1:0] CANCEL_FLAGS = flag_set(
      REASON_UNKNOWN_ORDER
  ) | flag_set(
      REASON_CANCEL_PENDING
  );
  localparam logic [LOOP_REASONS-1:0] REPLACE_FLAGS = EXPOSURE_FLAGS | CANCEL_FLAGS | flag_set(
      REASON_REPLACE_PENDING
  );

  // SUB-SLOT SCHEDULE
  logic                        order_present_w4;
  logic                        report_present_w4;
  logic                        report_first_w4;

  // DECIDE
  logic                        static_decide_reject_w4;
  reason_e                     static_decide_reason_w4;
  logic     [LOOP_REASONS-1:0] flag_mask;
  logic     [LOOP_REASONS-1:0] flag_mask_w4;
  logic     [LOOP_REASONS-1:0] loop_flags_a1;
  logic     [LOOP_REASONS-1:0] loop_fails_a1;
  reason_e                     loop_reason_a1;
  logic                        order_decide_a1;
  verdict_t                    decide_wheel_verdict_a1;

  // SUB-SLOT SCHEDULE
  // The earlier arrival takes sub-slot A and a report wins a tie. A lone event always takes A.
  assign order_present_w4 = ingress_all_order_w4.kind != EVENT_NONE;
  assign report_present_w4 = ingress_all_report_w4.kind != EVENT_NONE;
  assign report_first_w4 = report_present_w4 && (!order_present_w4
      || ingress_all_report_w4.arrival_phase <= ingress_all_order_w4.arrival_phase);

  always_comb begin
    eval_all_apply_valid_a0  = 1'b0;
    eval_all_apply_report_a0 = report_first_w4;
    unique case (ingress_all_phase_q)
      PHASE_A_FIRST: eval_all_apply_valid_a0 = order_present_w4 || report_present_w4;
      PHASE_B_FIRST: begin
        eval_all_apply_valid_a0  = order_present_w4 && report_present_w4;
        eval_all_apply_report_a0 = !report_first_w4;
      end
      default: ;
    endcase
  end

  assign eval_all_apply_event_a0 = eval_all_apply_report_a0 ? ingress_all_report_w4
                                                            : ingress_all_order_w4;

  // The lanes hold for the whole window, so a1 selects from them again rather than copying the
  // record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_all_apply_valid_a1  <= 1'b0;
      eval_all_apply_report_a1 <= 1'b0;
    end else begin
      eval_all_apply_valid_a1  <= eval_all_apply_valid_a0;
      eval_all_apply_report_a1 <= eval_all_apply_report_a0;
    end
  end

  assign eval_all_apply_event_a1 = eval_all_apply_report_a1 ? ingress_all_report_w4
                                                            : ingress_all_order_w4;

  // STATIC CHECKS
  erd_static_checks u_static_checks (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .ingress_all_phase_q           (ingress_all_phase_q),
      .ingress_all_order_w2          (ingress_all_order_w2),
      .ingress_all_order_w3          (ingress_all_order_w3),
      .tables_all_order_instrument_w2(tables_all_order_instrument_w2),
      .tables_all_order_account_w2   (tables_all_order_account_w2),
      .price_all_order_ref_w2        (price_all_order_ref_w2),
      .regs_all_session_q            (regs_all_session_q),
      .regs_all_global_q             (regs_all_global_q),
      .mul_eval_checks_w4            (mul_eval_checks_w4),
      .mul_all_order_products_w4     (mul_all_order_products_w4),
      .static_decide_reject_w4       (static_decide_reject_w4),
      .static_decide_reason_w4       (static_decide_reason_w4)
  );

  // FLAG MASK BY ORDER TYPE
  always_comb begin
    unique case (ingress_all_order_w4.event_type)
      ORDER_NEW:     flag_mask = NEW_FLAGS;
      ORDER_CANCEL:  flag_mask = CANCEL_FLAGS;
      ORDER_REPLACE: flag_mask = REPLACE_FLAGS;
      default:       flag_mask = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flag_mask_w4 <= '0;
    else if (ingress_all_phase_q == PHASE_A_FIRST) flag_mask_w4 <= flag_mask;
  end

  // DECIDE
  always_comb begin
    loop_flags_a1 = '0;
    loop_flags_a1[flag_of(REASON_DUPLICATE)] = otable_eval_flags_a1.duplicate;
    loop_flags_a1[flag_of(REASON_UNKNOWN_ORDER)] = otable_eval_flags_a1.unknown_order;
    loop_flags_a1[flag_of(REASON_CANCEL_PENDING)] = otable_eval_flags_a1.cancel_pending;
    loop_flags_a1[flag_of(REASON_REPLACE_PENDING)] = otable_eval_flags_a1.replace_pending;
    loop_flags_a1[flag_of(REASON_ORDER_SET_FULL)] = otable_eval_flags_a1.set_full;
    loop_flags_a1[flag_of(REASON_POSITION_SET_FULL)] = expo_eval_flags_a1.set_full;
    loop_flags_a1[flag_of(REASON_SHORT_SELL_RESTRICTED)] = expo_eval_flags_a1.short_sell_restricted;
    loop_flags_a1[flag_of(REASON_LONG_LIMIT)] = expo_eval_flags_a1.long_limit;
    loop_flags_a1[flag_of(REASON_SHORT_LIMIT)] = expo_eval_flags_a1.short_limit;
    loop_flags_a1[flag_of(REASON_CREDIT_OVERFLOW)] = expo_eval_flags_a1.credit_overflow;
    loop_flags_a1[flag_of(REASON_CREDIT_LIMIT)] = expo_eval_flags_a1.credit_limit;
    loop_flags_a1[flag_of(REASON_SESSION_RATE)] = kill_eval_session_rate_a1;
    loop_flags_a1[flag_of(REASON_ACCOUNT_RATE)] = expo_eval_flags_a1.account_rate;
  end

  assign loop_fails_a1 = loop_flags_a1 & flag_mask_w4;

  always_comb begin
    loop_reason_a1 = REASON_NONE;
    for (int flag = LOOP_REASONS - 1; flag >= 0; flag--) begin
      if (loop_fails_a1[flag]) loop_reason_a1 = reason_e'(REASON_DUPLICATE + REASON_WIDTH'(flag));
    end
  end

  assign order_decide_a1 = eval_all_apply_valid_a1 && !eval_all_apply_report_a1;

  always_comb begin
    eval_all_apply_accept_a1 = eval_all_apply_valid_a1;
    eval_all_apply_reason_a1 = REASON_NONE;
    if (order_decide_a1) begin
      eval_all_apply_accept_a1 = !static_decide_reject_w4 && loop_fails_a1 == '0;
      eval_all_apply_reason_a1 = static_decide_reject_w4 ? static_decide_reason_w4 : loop_reason_a1;
    end
  end

  // VERDICT
  assign decide_wheel_verdict_a1 = '{
          sequence_number: ingress_all_order_w4.sequence_number,
          client_order_id: ingress_all_order_w4.client_order_id,
          session: ingress_all_order_w4.session,
          reason: eval_all_apply_reason_a1,
          accept: eval_all_apply_accept_a1
      };

  erd_verdict_wheel u_verdict_wheel (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_all_cycle_q    (ingress_all_cycle_q),
      .decide_wheel_valid_a1  (order_decide_a1),
      .decide_wheel_arrival_a1(ingress_all_order_w4.arrival_cycle),
      .decide_wheel_verdict_a1(decide_wheel_verdict_a1),
      .verdict_valid          (verdict_valid),
      .verdict_accept         (verdict_accept),
      .verdict_reason         (verdict_reason),
      .verdict_session        (verdict_session),
      .verdict_client_order_id(verdict_client_order_id),
      .verdict_sequence       (verdict_sequence)
  );

endmodule
