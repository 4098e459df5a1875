// Check evaluator: static checks, decide in the last loop stage, reason priority and verdict release.
module erd_check_eval
  import erd_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic [CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,

    // LANES AND CONFIGURATION
    input lane_t                           ingress_all_order_w2,
    input lane_t                           ingress_all_order_w3,
    // Only the kind and type of the round's order, and the verdict fields after it, are read.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t                           ingress_all_order_w4,
    input lane_t                           ingress_all_order_w5,
    // verilator lint_on UNUSEDSIGNAL
    input instrument_row_t                 tables_all_order_instrument_w2,
    input account_row_t                    tables_all_order_account_w2,
    input ref_row_t                        price_all_order_ref_w2,
    input session_config_t  [SESSIONS-1:0] regs_all_session_q,
    input global_config_t                  regs_all_global_q,
    input static_products_t                mul_eval_checks_w4,
    input order_products_t                 mul_all_order_products_w4,

    // LOOP FLAGS
    input order_flags_t    otable_eval_flags_l3,
    input exposure_flags_t expo_eval_flags_l3,        // combinational from the exposure compares
    input logic            kill_eval_session_rate_l3,

    // DECISION
    output logic    eval_otable_accept_l4,
    output logic    eval_expo_accept_l4,
    output logic    eval_kill_accept_l4,
    output reason_e eval_audit_reason_l5,

    // VERDICT
    output logic                           verdict_valid,
    output logic                           verdict_accept,
    output logic [       REASON_WIDTH-1:0] verdict_reason,
    output logic [SESSION_FIELD_WIDTH-1:0] verdict_session,
    output logic [         COID_WIDTH-1:0] verdict_client_order_id,
    output logic [     SEQUENCE_WIDTH-1:0] verdict_sequence
);

  localparam int PHASE_L0 = 0;  // also L4
  localparam int PHASE_L1 = 1;  // also L5
  localparam int PHASE_L3 = 3;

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

  // PHASE
  logic [PHASES-1:0] phase_one_hot_q;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      // verilator lint_off PINCONNECTEMPTY
      .phase_q        (),                // only the one-hot decode is used
      // verilator lint_on PINCONNECTEMPTY
      .phase_one_hot_q(phase_one_hot_q)
  );

  // STATIC CHECKS
  logic    static_decide_reject_w4;
  reason_e static_decide_reason_w4;

  erd_static_checks u_static_checks (
      .clk                           (clk),
      .rst_n                         (rst_n),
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
  // A round without an order gets an empty mask and an order flag of zero.
  logic [LOOP_REASONS-1:0] flag_mask;
  logic [LOOP_REASONS-1:0] flag_mask_w4;
  logic                    order_present_w4;

  always_comb begin
    unique case (ingress_all_order_w4.event_type)
      ORDER_NEW:     flag_mask = NEW_FLAGS;
      ORDER_CANCEL:  flag_mask = CANCEL_FLAGS;
      ORDER_REPLACE: flag_mask = REPLACE_FLAGS;
      default:       flag_mask = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_mask_w4     <= '0;
      order_present_w4 <= 1'b0;
    end else if (phase_one_hot_q[PHASE_L0]) begin
      flag_mask_w4     <= flag_mask;
      order_present_w4 <= ingress_all_order_w4.kind == EVENT_ORDER;
    end
  end

  // DECIDE, L3
  // The exposure flags come straight from the exposure compares, so only the mask and one OR
  // follow them before the decision flops.
  logic [LOOP_REASONS-1:0] loop_flags_l3;
  logic [LOOP_REASONS-1:0] loop_fails_l3;
  logic                    decide_accept_l3;

  always_comb begin
    loop_flags_l3 = '0;
    loop_flags_l3[flag_of(REASON_DUPLICATE)] = otable_eval_flags_l3.duplicate;
    loop_flags_l3[flag_of(REASON_UNKNOWN_ORDER)] = otable_eval_flags_l3.unknown_order;
    loop_flags_l3[flag_of(REASON_CANCEL_PENDING)] = otable_eval_flags_l3.cancel_pending;
    loop_flags_l3[flag_of(REASON_REPLACE_PENDING)] = otable_eval_flags_l3.replace_pending;
    loop_flags_l3[flag_of(REASON_ORDER_SET_FULL)] = otable_eval_flags_l3.set_full;
    loop_flags_l3[flag_of(REASON_POSITION_SET_FULL)] = expo_eval_flags_l3.set_full;
    loop_flags_l3[flag_of(REASON_SHORT_SELL_RESTRICTED)] = expo_eval_flags_l3.short_sell_restricted;
    loop_flags_l3[flag_of(REASON_LONG_LIMIT)] = expo_eval_flags_l3.long_limit;
    loop_flags_l3[flag_of(REASON_SHORT_LIMIT)] = expo_eval_flags_l3.short_limit;
    loop_flags_l3[flag_of(REASON_CREDIT_OVERFLOW)] = expo_eval_flags_l3.credit_overflow;
    loop_flags_l3[flag_of(REASON_CREDIT_LIMIT)] = expo_eval_flags_l3.credit_limit;
    loop_flags_l3[flag_of(REASON_SESSION_RATE)] = kill_eval_session_rate_l3;
    loop_flags_l3[flag_of(REASON_ACCOUNT_RATE)] = expo_eval_flags_l3.account_rate;
  end

  assign loop_fails_l3 = loop_flags_l3 & flag_mask_w4;
  assign decide_accept_l3 = order_present_w4 && !static_decide_reject_w4 && loop_fails_l3 == '0;

  // DECISION COPIES, L4
  // Each consumer unit gets its own flop, so the decision net stays short.
  logic    [LOOP_REASONS-1:0] loop_fails_l4;
  logic                       order_present_l4;
  reason_e                    static_reason_l4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_otable_accept_l4 <= 1'b0;
      eval_expo_accept_l4   <= 1'b0;
      eval_kill_accept_l4   <= 1'b0;
      loop_fails_l4         <= '0;
      order_present_l4      <= 1'b0;
      static_reason_l4      <= REASON_NONE;
    end else if (phase_one_hot_q[PHASE_L3]) begin
      eval_otable_accept_l4 <= decide_accept_l3;
      eval_expo_accept_l4   <= decide_accept_l3;
      eval_kill_accept_l4   <= decide_accept_l3;
      loop_fails_l4         <= loop_fails_l3;
      order_present_l4      <= order_present_w4;
      static_reason_l4      <= static_decide_reason_w4;
    end
  end

  // REASON, L4
  // A static reason outranks every loop reason, and a lower loop code outranks a higher one.
  reason_e loop_reason_l4;
  reason_e order_reason_l4;

  always_comb begin
    loop_reason_l4 = REASON_NONE;
    for (int flag = LOOP_REASONS - 1; flag >= 0; flag--) begin
      if (loop_fails_l4[flag]) loop_reason_l4 = reason_e'(REASON_DUPLICATE + REASON_WIDTH'(flag));
    end
  end

  always_comb begin
    order_reason_l4 = REASON_NONE;
    if (order_present_l4) begin
      order_reason_l4 = static_reason_l4 != REASON_NONE ? static_reason_l4 : loop_reason_l4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) eval_audit_reason_l5 <= REASON_NONE;
    else if (phase_one_hot_q[PHASE_L0]) eval_audit_reason_l5 <= order_reason_l4;
  end

  // VERDICT WHEEL, L5
  // The order is in the w5 lane for the whole of W+5, and an accepted order has reason NONE.
  logic     decide_wheel_valid_l5;
  verdict_t decide_wheel_verdict_l5;

  assign decide_wheel_valid_l5 = phase_one_hot_q[PHASE_L1]
      && ingress_all_order_w5.kind == EVENT_ORDER;

  assign decide_wheel_verdict_l5 = '{
          sequence_number: ingress_all_order_w5.sequence_number,
          client_order_id: ingress_all_order_w5.client_order_id,
          session: ingress_all_order_w5.session,
          reason: eval_audit_reason_l5,
          accept: eval_audit_reason_l5 == REASON_NONE
      };

  erd_verdict_wheel u_verdict_wheel (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_all_cycle_q    (ingress_all_cycle_q),
      .decide_wheel_valid_l5  (decide_wheel_valid_l5),
      .decide_wheel_arrival_l5(ingress_all_order_w5.arrival_cycle),
      .decide_wheel_verdict_l5(decide_wheel_verdict_l5),
      .verdict_valid          (verdict_valid),
      .verdict_accept         (verdict_accept),
      .verdict_reason         (verdict_reason),
      .verdict_session        (verdict_session),
      .verdict_client_order_id(verdict_client_order_id),
      .verdict_sequence       (verdict_sequence)
  );

endmodule
