// Exchange report decode and its effect on the matched open order.
module erd_report_proc
  import erd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic  [PHASE_WIDTH-1:0] ingress_all_phase_q,
    // Only the fill quantity of the lanes and the live products are read.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t                   ingress_all_report_w3,
    input lane_t                   ingress_all_report_w4,

    input report_products_t mul_all_report_products_w4,
    // verilator lint_on UNUSEDSIGNAL

    input logic  eval_all_apply_valid_a0,
    input logic  eval_all_apply_report_a0,
    input lane_t eval_all_apply_event_a0,

    input  logic           otable_report_hit_a0,
    input  order_entry_t   otable_report_entry_a0,
    output report_effect_t report_otable_effect_a0
);

  localparam int DIGITS = QUANTITY_WIDTH / 2 + 1;  // unsigned radix-4 recode
  localparam int DIGIT_BITS = 3;
  localparam int TREE_ROWS = DIGITS + 2;  // partial products, open notional, negation ones

  // FILL DIGITS
  // The fill quantity is recoded in the cycle before its a0: phase 3 for sub-slot A from round W+3,
  // phase 1 for sub-slot B from round W+4.
  logic [DIGITS-1:0][DIGIT_BITS-1:0] fill_digits;
  logic [DIGITS-1:0][DIGIT_BITS-1:0] fill_digits_q;
  logic [QUANTITY_WIDTH-1:0] next_fill;
  logic fill_digits_load;

  assign fill_digits_load = ingress_all_phase_q == PHASE_REPORT_READ
      || ingress_all_phase_q == PHASE_REPORT_WRITE;
  assign next_fill = ingress_all_phase_q == PHASE_REPORT_READ
      ? ingress_all_report_w4.quantity : ingress_all_report_w3.quantity;

  erd_booth_recode #(
      .WIDTH (QUANTITY_WIDTH),
      .SIGNED(1'b0)
  ) u_fill_recode (
      .multiplier(next_fill),
      .digits    (fill_digits)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_digits_q <= '0;
    else if (fill_digits_load) fill_digits_q <= fill_digits;
  end

  // RELEASED NOTIONAL
  // N - f x U in one tree: the inverted partial products plus one per row make the negated product.
  logic [NOTIONAL_WIDTH-1:0] product_rows[DIGITS];
  logic [NOTIONAL_WIDTH-1:0] tree_rows[TREE_ROWS];
  logic [NOTIONAL_WIDTH-1:0] tree_sum;
  logic [NOTIONAL_WIDTH-1:0] tree_carry;
  logic [NOTIONAL_WIDTH-1:0] notional_after_fill;
  logic unused_carry_out;

  erd_booth_pp #(
      .A_WIDTH      (UNIT_NOTIONAL_WIDTH),
      .A_SIGNED     (1'b0),
      .B_WIDTH      (QUANTITY_WIDTH),
      .B_SIGNED     (1'b0),
      .PRODUCT_WIDTH(NOTIONAL_WIDTH)
  ) u_fill_rows (
      .digits      (fill_digits_q),
      .multiplicand(otable_report_entry_a0.live.unit_notional),
      .rows        (product_rows)
  );

  always_comb begin
    for (int row = 0; row < DIGITS; row++) tree_rows[row] = ~product_rows[row];
    tree_rows[DIGITS]   = otable_report_entry_a0.live.open_notional;
    tree_rows[DIGITS+1] = NOTIONAL_WIDTH'(DIGITS);
  end

  erd_dadda_tree #(
      .ROWS (TREE_ROWS),
      .WIDTH(NOTIONAL_WIDTH)
  ) u_fill_tree (
      .rows (tree_rows),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_fill_add (
      .a        (tree_sum),
      .b        (tree_carry),
      .carry_in (1'b0),
      .sum      (notional_after_fill),
      .carry_out(unused_carry_out)
  );

  // DECODE
  // verilator lint_off UNUSEDSIGNAL
  lane_t report;  // type, request, price and quantity are read
  // verilator lint_on UNUSEDSIGNAL
  logic is_report;
  logic answers_new;
  logic answers_cancel;
  logic answers_replace;
  logic [QUANTITY_WIDTH-1:0] fill;
  logic [QUANTITY_WIDTH-1:0] leaves;
  logic fill_takes_all;

  assign report = eval_all_apply_event_a0;
  assign is_report = eval_all_apply_valid_a0 && eval_all_apply_report_a0
      && report.kind == EVENT_REPORT && otable_report_hit_a0;
  assign answers_new = report.request == ORDER_NEW;
  assign answers_cancel = report.request == ORDER_CANCEL;
  assign answers_replace = report.request == ORDER_REPLACE;
  assign fill = report.quantity;
  assign leaves = otable_report_entry_a0.live.leaves;
  assign fill_takes_all = fill >= leaves;

  // CARRIED LIVE TERMS
  live_terms_t carried;

  always_comb begin
    carried.price = report.price;
    carried.leaves = report.quantity;
    carried.unit_notional = mul_all_report_products_w4.live_unit_notional;
    carried.open_notional = mul_all_report_products_w4.live_notional;
  end

  // EFFECT
  order_entry_t entry;
  logic close;

  always_comb begin
    entry = otable_report_entry_a0;
    close = 1'b0;
    report_otable_effect_a0 = '0;

    case (report.event_type)
      REPORT_ACK: begin
        if (answers_new) begin
          entry.acknowledged = 1'b1;
          report_otable_effect_a0.change = 1'b1;
        end else if (answers_replace) begin
          entry.live = carried;
          entry.replace_pending = 1'b0;
          entry.requested = '0;
          close = carried.leaves == '0;
          report_otable_effect_a0.change = 1'b1;
        end
      end

      // Requested terms are left alone, so a pending replace stays fully reserved.
      REPORT_PARTIAL_FILL, REPORT_FULL_FILL: begin
        entry.live.leaves = fill_takes_all ? '0 : leaves - fill;
        entry.live.open_notional = fill_takes_all ? '0 : notional_after_fill;
        close = fill_takes_all && !otable_report_entry_a0.replace_pending;
        report_otable_effect_a0.overfill = fill > leaves;
        report_otable_effect_a0.change = 1'b1;
      end

      REPORT_CANCEL_ACK, REPORT_UNSOLICITED: begin
        close = 1'b1;
        report_otable_effect_a0.change = 1'b1;
      end

      REPORT_REJECT: begin
        if (answers_new) begin
          close = 1'b1;
          report_otable_effect_a0.change = 1'b1;
        end else if (answers_replace) begin
          entry.live = carried;
          entry.replace_pending = 1'b0;
          entry.requested = '0;
          close = carried.leaves == '0;
          report_otable_effect_a0.change = 1'b1;
        end else if (answers_cancel) begin
          entry.cancel_pending = 1'b0;
          entry.cancel_requested = 1'b0;
          report_otable_effect_a0.rewalk = 1'b1;
          report_otable_effect_a0.change = 1'b1;
        end
      end

      default: ;
    endcase

    if (!is_report) report_otable_effect_a0 = '0;
    report_otable_effect_a0.entry = close ? '0 : entry;
  end

endmodule
