// Static order checks on the configuration read, reduced to one reason ahead of the loop round.
module erd_static_checks
  import erd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The checks read only some fields of these records.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w3,
    input instrument_row_t tables_all_order_instrument_w2,
    input account_row_t tables_all_order_account_w2,
    input ref_row_t price_all_order_ref_w2,
    input session_config_t [SESSIONS-1:0] regs_all_session_q,
    input global_config_t regs_all_global_q,
    input static_products_t mul_eval_checks_w4,
    input order_products_t mul_all_order_products_w4,
    // verilator lint_on UNUSEDSIGNAL
    output logic static_decide_reject_w4,  // from phase 1 of W+4
    output reason_e static_decide_reason_w4  // from phase 1 of W+4
);

  localparam int PHASE_WINDOW_FIRST = 0;
  localparam int PHASE_WINDOW_LAST = 3;
  localparam int unsigned MAX_AGE_WIDTH = $bits(regs_all_global_q.ref_max_age);
  localparam int unsigned MAX_NOTIONAL_WIDTH = $bits(tables_all_order_account_w2.max_notional);

  if (SESSIONS >= 2 ** SESSION_FIELD_WIDTH || ACCOUNTS >= 2 ** ACCOUNT_FIELD_WIDTH ||
      INSTRUMENTS >= 2 ** INSTRUMENT_FIELD_WIDTH) begin : g_range_check
    $error("erd_static_checks: a table size does not fit its record field");
  end

  logic                             window_first;
  logic                             window_last;

  // CONFIGURATION IN FORCE AT THE READ
  logic    [          SESSIONS-1:0] session_enabled;
  logic    [          SESSIONS-1:0] session_enabled_w2;
  logic    [     MAX_AGE_WIDTH-1:0] ref_max_age_w2;

  // CHECKS ON THE CONFIGURATION ROWS
  logic    [         TOD_WIDTH-1:0] reference_age_w2;
  logic                             session_unknown;
  logic                             account_unknown;
  logic                             instrument_unknown;
  logic                             quantity_above_max;
  logic                             session_unknown_w3;
  logic                             account_unknown_w3;
  logic                             instrument_unknown_w3;
  logic                             quantity_above_max_w3;
  logic                             restricted_w3;
  logic                             reference_missing_w3;
  logic                             reference_stale_w3;
  logic    [MAX_NOTIONAL_WIDTH-1:0] max_notional_w3;

  // REASONS BEFORE THE PRODUCTS
  logic                             terms_checked;
  reason_e                          leading_reason;
  reason_e                          trailing_reason;
  logic                             terms_checked_w4;
  reason_e                          leading_reason_w4;
  reason_e                          trailing_reason_w4;
  logic    [MAX_NOTIONAL_WIDTH-1:0] max_notional_w4;

  // FINAL REASON
  logic                             notional_above_max;
  reason_e                          static_reason;

  // PHASE
  logic    [            PHASES-1:0] phase_one_hot_q;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      // verilator lint_off PINCONNECTEMPTY
      .phase_q        (),                // only the one-hot decode is used
      // verilator lint_on PINCONNECTEMPTY
      .phase_one_hot_q(phase_one_hot_q)
  );

  assign window_first = phase_one_hot_q[PHASE_WINDOW_FIRST];
  assign window_last  = phase_one_hot_q[PHASE_WINDOW_LAST];

  // SESSION AND GLOBAL SAMPLES
  // An order uses the configuration in force at its read in W+1. A commit switches the registers
  // only at a window boundary, so the value in the last cycle of W+1 is that one.
  for (genvar session = 0; session < SESSIONS; session++) begin : g_session
    assign session_enabled[session] = regs_all_session_q[session].enabled;
  end

  always_ff @(posedge clk) begin
    if (window_last) session_enabled_w2 <= session_enabled;
    if (window_last) ref_max_age_w2 <= regs_all_global_q.ref_max_age;
  end

  // W+2
  // The reference age gets a cycle of its own ahead of the compare against the maximum age.
  always_ff @(posedge clk) begin
    if (window_first) reference_age_w2 <= ingress_all_order_w2.tod - price_all_order_ref_w2.stamp;
  end

  assign session_unknown = ingress_all_order_w2.session >= SESSION_FIELD_WIDTH'(SESSIONS)
      || !session_enabled_w2[ingress_all_order_w2.session[SESSION_INDEX_WIDTH-1:0]];
  assign account_unknown = ingress_all_order_w2.account >= ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
      || !tables_all_order_account_w2.valid;
  assign instrument_unknown = ingress_all_order_w2.instrument
      >= INSTRUMENT_FIELD_WIDTH'(INSTRUMENTS) || !tables_all_order_instrument_w2.valid;
  assign quantity_above_max = ingress_all_order_w2.quantity
      > tables_all_order_account_w2.max_quantity;

  always_ff @(posedge clk) begin
    if (window_last) session_unknown_w3 <= session_unknown;
    if (window_last) account_unknown_w3 <= account_unknown;
    if (window_last) instrument_unknown_w3 <= instrument_unknown;
    if (window_last) quantity_above_max_w3 <= quantity_above_max;
    if (window_last) begin
      restricted_w3 <= tables_all_order_instrument_w2.restricted[
          tables_all_order_account_w2.account_class];
    end
    if (window_last) reference_missing_w3 <= !price_all_order_ref_w2.valid;
    if (window_last) reference_stale_w3 <= reference_age_w2 > ref_max_age_w2;
    if (window_last) max_notional_w3 <= tables_all_order_account_w2.max_notional;
  end

  // W+3
  // Cancels are checked only up to the kill reasons.
  assign terms_checked = ingress_all_order_w3.event_type != ORDER_CANCEL;

  always_comb begin
    leading_reason = REASON_NONE;
    if (ingress_all_order_w3.framing_error) leading_reason = REASON_FRAMING;
    else if (ingress_all_order_w3.bad_field) leading_reason = REASON_BAD_FIELD;
    else if (ingress_all_order_w3.disabled) leading_reason = REASON_GATE_DISABLED;
    else if (session_unknown_w3) leading_reason = REASON_UNKNOWN_SESSION;
    else if (account_unknown_w3) leading_reason = REASON_UNKNOWN_ACCOUNT;
    else if (instrument_unknown_w3) leading_reason = REASON_UNKNOWN_INSTRUMENT;
    else if (ingress_all_order_w3.killed == KILL_GLOBAL) leading_reason = REASON_KILL_GLOBAL;
    else if (ingress_all_order_w3.killed == KILL_SESSION) leading_reason = REASON_KILL_SESSION;
    else if (ingress_all_order_w3.killed == KILL_ACCOUNT) leading_reason = REASON_KILL_ACCOUNT;
    else if (terms_checked && ingress_all_order_w3.quantity == '0)
      leading_reason = REASON_BAD_QUANTITY;
    else if (terms_checked && quantity_above_max_w3) leading_reason = REASON_MAX_QUANTITY;
  end

  always_comb begin
    trailing_reason = REASON_NONE;
    if (!terms_checked) trailing_reason = REASON_NONE;
    else if (restricted_w3) trailing_reason = REASON_RESTRICTED;
    else if (reference_missing_w3) trailing_reason = REASON_REF_MISSING;
    else if (reference_stale_w3) trailing_reason = REASON_REF_STALE;
  end

  always_ff @(posedge clk) begin
    if (window_last) terms_checked_w4 <= terms_checked;
    if (window_last) leading_reason_w4 <= leading_reason;
    if (window_last) trailing_reason_w4 <= trailing_reason;
    if (window_last) max_notional_w4 <= max_notional_w3;
  end

  // W+4, FIRST CYCLE
  // N lands at the end of W+3, so the notional compare and the merge with the product checks take
  // L0, well ahead of the decide stage.
  assign notional_above_max = mul_all_order_products_w4.notional > NOTIONAL_WIDTH'(max_notional_w4);

  always_comb begin
    static_reason = REASON_NONE;
    if (leading_reason_w4 != REASON_NONE) static_reason = leading_reason_w4;
    else if (terms_checked_w4 && notional_above_max) static_reason = REASON_MAX_NOTIONAL;
    else if (terms_checked_w4 && !mul_eval_checks_w4.tick_aligned) static_reason = REASON_TICK;
    else if (terms_checked_w4 && !mul_eval_checks_w4.lot_aligned) static_reason = REASON_LOT;
    else if (trailing_reason_w4 != REASON_NONE) static_reason = trailing_reason_w4;
    else if (terms_checked_w4 && mul_eval_checks_w4.collar_outside) static_reason = REASON_COLLAR;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      static_decide_reject_w4 <= 1'b0;
      static_decide_reason_w4 <= REASON_NONE;
    end else if (window_first) begin
      static_decide_reject_w4 <= static_reason != REASON_NONE;
      static_decide_reason_w4 <= static_reason;
    end
  end

endmodule
