// Report effects on the resolved open order and the fill release product of the round.
module erd_report_proc
  import erd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input logic [PHASES-1:0] phase,  // L1 to L3 only
    // verilator lint_on UNUSEDSIGNAL

    // The lanes and products are read only for the fields a report or an insert uses.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t            ingress_all_report_w3,
    input lane_t            ingress_all_report_w4,
    input lane_t            ingress_all_order_w4,
    input report_products_t mul_all_report_products_w4,
    input order_products_t  mul_all_order_products_w4,

    // RESOLVED ENTRY, L1
    // The accept outcome differs only when the order of the round comes first and acts on the same
    // entry: it inserted the entry, set cancel pending, or added a replace.
    input order_entry_t entry_l1,
    // verilator lint_on UNUSEDSIGNAL
    input logic         hit_reject_l1,
    input logic         hit_accept_l1,
    input logic         insert_accept_l1,
    input logic         cancel_accept_l1,
    input logic         replace_accept_l1,

    // EFFECTS, L2
    output report_flags_t flags_reject_l2,
    output report_flags_t flags_accept_l2,
    output live_terms_t   live_l2,                // notional only where the fill does not set it
    output logic          live_release_l2,        // live notional is the fill result below
    output reservation_t  reservation_reject_l2,
    output reservation_t  reservation_accept_l2,
    output release_t      release_l2,

    // FILL RESULT, L3
    output logic [NOTIONAL_WIDTH-1:0] live_notional_l3
);

  localparam int DIGITS = QUANTITY_WIDTH / 2 + 1;  // unsigned radix-4 recode
  localparam int DIGIT_BITS = 3;
  localparam int SUM_WIDTH = NOTIONAL_SUM_WIDTH;

  logic stage_l1;
  logic stage_l2;
  logic stage_l3;

  assign stage_l1 = phase[1];
  assign stage_l2 = phase[2];
  assign stage_l3 = phase[3];

  // FILL DIGITS
  // The fill quantity is recoded in round W+3, so L1 starts from the Booth rows.
  logic [DIGITS-1:0][DIGIT_BITS-1:0] fill_digits;
  logic [DIGITS-1:0][DIGIT_BITS-1:0] fill_digits_q;

  erd_booth_recode #(
      .WIDTH (QUANTITY_WIDTH),
      .SIGNED(1'b0)
  ) u_fill_recode (
      .multiplier(ingress_all_report_w3.quantity),
      .digits    (fill_digits)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_digits_q <= '0;
    else if (stage_l3) fill_digits_q <= fill_digits;
  end

  // LIVE TERMS BEFORE THE REPORT
  // An entry inserted by the order of the round starts from the order's terms.
  live_terms_t live_before;
  logic sell_before;

  always_comb begin
    live_before = entry_l1.live;
    sell_before = entry_l1.side;
    if (insert_accept_l1) begin
      live_before.price = ingress_all_order_w4.price;
      live_before.leaves = ingress_all_order_w4.quantity;
      live_before.unit_notional = mul_all_order_products_w4.unit_notional;
      live_before.open_notional = mul_all_order_products_w4.notional;
      sell_before = ingress_all_order_w4.side == SIDE_SELL;
    end
  end

  // RELEASE PRODUCT
  // Radix-4 Booth rows and Dadda compression (High-Performance Superscalar CPU: Microarchitecture
  // Analysis and Design, section 6.2), kept in carry-save form. The rows are made at the loop sum
  // width, so the pair adds up to f x U modulo that width.
  logic [SUM_WIDTH-1:0] product_rows  [DIGITS];
  logic [SUM_WIDTH-1:0] product_sum;
  logic [SUM_WIDTH-1:0] product_carry;

  erd_booth_pp #(
      .A_WIDTH      (UNIT_NOTIONAL_WIDTH),
      .A_SIGNED     (1'b0),
      .B_WIDTH      (QUANTITY_WIDTH),
      .B_SIGNED     (1'b0),
      .PRODUCT_WIDTH(SUM_WIDTH)
  ) u_fill_rows (
      .digits      (fill_digits_q),
      .multiplicand(live_before.unit_notional),
      .rows        (product_rows)
  );

  erd_dadda_tree #(
      .ROWS (DIGITS),
      .WIDTH(SUM_WIDTH)
  ) u_fill_tree (
      .rows (product_rows),
      .sum  (product_sum),
      .carry(product_carry)
  );

  // DECODE
  logic is_ack;
  logic is_fill;
  logic is_close;
  logic is_reject;
  logic answers_new;
  logic answers_cancel;
  logic answers_replace;
  logic carries_terms;
  logic [QUANTITY_WIDTH-1:0] fill;

  assign is_ack = ingress_all_report_w4.event_type == REPORT_ACK;
  assign is_fill = ingress_all_report_w4.event_type == REPORT_PARTIAL_FILL
      || ingress_all_report_w4.event_type == REPORT_FULL_FILL;
  assign is_reject = ingress_all_report_w4.event_type == REPORT_REJECT;
  assign is_close = ingress_all_report_w4.event_type == REPORT_CANCEL_ACK
      || ingress_all_report_w4.event_type == REPORT_UNSOLICITED;
  assign answers_new = ingress_all_report_w4.request == ORDER_NEW;
  assign answers_cancel = ingress_all_report_w4.request == ORDER_CANCEL;
  assign answers_replace = ingress_all_report_w4.request == ORDER_REPLACE;
  assign carries_terms = (is_ack || is_reject) && answers_replace;
  assign fill = ingress_all_report_w4.quantity;

  // FILL AGAINST THE LIVE LEAVES
  // leaves - fill tells both the overfill and the remaining leaves.
  logic [QUANTITY_WIDTH:0] leaves_less_fill;
  logic fill_takes_all;
  logic overfill;
  logic [QUANTITY_WIDTH-1:0] leaves_after_fill;

  assign leaves_less_fill = {1'b0, live_before.leaves} - {1'b0, fill};
  assign fill_takes_all = leaves_less_fill[QUANTITY_WIDTH] || leaves_less_fill == '0;
  assign overfill = leaves_less_fill[QUANTITY_WIDTH];
  assign leaves_after_fill = fill_takes_all ? '0 : leaves_less_fill[QUANTITY_WIDTH-1:0];

  // LIVE TERMS AFTER THE REPORT
  live_terms_t live_l2_d;

  always_comb begin
    live_l2_d = live_before;
    if (carries_terms) begin
      live_l2_d.price = ingress_all_report_w4.price;
      live_l2_d.leaves = ingress_all_report_w4.quantity;
      live_l2_d.unit_notional = mul_all_report_products_w4.live_unit_notional;
      live_l2_d.open_notional = mul_all_report_products_w4.live_notional;
    end else if (is_fill) begin
      live_l2_d.leaves = leaves_after_fill;
      live_l2_d.open_notional = '0;
    end
  end

  // ONE OUTCOME
  // Pending terms are those of the entry before the report: the resolved entry, or for the accept
  // outcome after a replace of the round the order's requested terms.
  typedef struct packed {
    report_flags_t flags;
    reservation_t  reservation;
  } outcome_t;

  function automatic outcome_t outcome(input logic hit, input logic acknowledged,
                                       input logic replace_pending, input logic cancel_pending,
                                       input logic cancel_requested,
                                       input logic [QUANTITY_WIDTH-1:0] requested_leaves,
                                       input logic [NOTIONAL_WIDTH-1:0] requested_notional);
    outcome_t result;
    logic [QUANTITY_WIDTH-1:0] leaves;
    logic [NOTIONAL_WIDTH-1:0] notional;
    logic requested_leaves_above;
    logic requested_notional_above;
    logic requested_above_remainder;
    logic close;

    leaves = live_before.leaves;
    notional = live_before.open_notional;
    requested_leaves_above = replace_pending && requested_leaves > leaves;
    requested_notional_above = replace_pending && requested_notional > notional;
    // requested > leaves - fill, taken as requested + fill > leaves while the fill leaves some
    requested_above_remainder = replace_pending
        && {1'b0, requested_leaves} + {1'b0, fill} > {1'b0, leaves};

    result = '0;
    result.flags.hit = hit;
    result.flags.acknowledged = acknowledged;
    result.flags.replace_pending = replace_pending;
    result.flags.cancel_pending = cancel_pending;
    result.flags.cancel_requested = cancel_requested;

    result.reservation.applies = hit;
    result.reservation.sell = sell_before;
    result.reservation.quantity_before = requested_leaves_above ? requested_leaves : leaves;
    result.reservation.notional_before = requested_notional_above ? requested_notional : notional;

    // Nothing moves unless a case below says so.
    result.reservation.quantity_after = result.reservation.quantity_before;
    result.reservation.notional_base = result.reservation.notional_before;

    close = 1'b0;
    if (is_ack && answers_new) begin
      result.flags.acknowledged = 1'b1;
    end else if (carries_terms) begin
      result.flags.replace_pending = 1'b0;
      close = ingress_all_report_w4.quantity == '0;
      result.reservation.quantity_after = ingress_all_report_w4.quantity;
      result.reservation.notional_base = mul_all_report_products_w4.live_notional;
    end else if (is_reject && answers_new) begin
      close = 1'b1;
    end else if (is_reject && answers_cancel) begin
      result.flags.cancel_pending = 1'b0;
      result.flags.cancel_requested = 1'b0;
      result.flags.rewalk = hit;
    end else if (is_close) begin
      close = 1'b1;
    end else if (is_fill) begin
      // Requested terms are not reduced by fills, so a pending replace stays reserved.
      close = fill_takes_all && !replace_pending;
      result.flags.overfill = hit && overfill;
      if (fill_takes_all) begin
        result.reservation.quantity_after = replace_pending ? requested_leaves : '0;
      end else begin
        result.reservation.quantity_after = requested_above_remainder ? requested_leaves
                                                                       : leaves_after_fill;
      end
      if (fill_takes_all) begin
        result.reservation.notional_base = replace_pending ? requested_notional : '0;
      end else if (requested_notional_above) begin
        result.reservation.notional_base = requested_notional;
      end else begin
        // N - f x U, raised to the requested notional of a pending replace down
        result.reservation.notional_base = notional;
        result.reservation.notional_release = 1'b1;
        result.reservation.notional_floored = replace_pending;
        result.reservation.notional_floor = requested_notional;
      end
    end

    if (close) begin
      result.reservation.quantity_after = '0;
      result.reservation.notional_base = '0;
      result.reservation.notional_release = 1'b0;
      result.reservation.notional_floored = 1'b0;
    end
    result.flags.close = close;
    return result;
  endfunction

  outcome_t outcome_reject;
  outcome_t outcome_accept;

  assign outcome_reject = outcome(
      hit_reject_l1,
      entry_l1.acknowledged,
      entry_l1.replace_pending,
      entry_l1.cancel_pending,
      entry_l1.cancel_requested,
      entry_l1.requested.leaves,
      entry_l1.requested.open_notional
  );

  always_comb begin
    if (insert_accept_l1) begin
      outcome_accept = outcome(hit_accept_l1, 1'b0, 1'b0, 1'b0, 1'b0, '0, '0);
    end else if (replace_accept_l1) begin
      outcome_accept = outcome(
        hit_accept_l1,
        entry_l1.acknowledged,
        1'b1,
        entry_l1.cancel_pending,
        entry_l1.cancel_requested,
        ingress_all_order_w4.quantity,
        mul_all_order_products_w4.notional
      );
    end else begin
      outcome_accept = outcome(
        hit_accept_l1,
        entry_l1.acknowledged,
        entry_l1.replace_pending,
        entry_l1.cancel_pending || cancel_accept_l1,
        entry_l1.cancel_requested,
        entry_l1.requested.leaves,
        entry_l1.requested.open_notional
      );
    end
  end

  // L1 REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_reject_l2 <= '0;
      flags_accept_l2 <= '0;
    end else if (stage_l1) begin
      flags_reject_l2 <= outcome_reject.flags;
      flags_accept_l2 <= outcome_accept.flags;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_l1) begin
      live_l2               <= live_l2_d;
      live_release_l2       <= is_fill && !fill_takes_all;
      reservation_reject_l2 <= outcome_reject.reservation;
      reservation_accept_l2 <= outcome_accept.reservation;
      release_l2            <= '{carry: product_carry, sum: product_sum};
    end
  end

  // LIVE NOTIONAL AFTER THE FILL, L2
  // N - f x U = N + ~sum + ~carry + 2. The carry-save adder takes the first one as the carry in of
  // its shifted carry row, the prefix adder the second.
  logic [SUM_WIDTH-1:0] remainder_sum;
  logic [SUM_WIDTH-1:0] remainder_carry;
  logic [SUM_WIDTH-1:0] notional_wide;

  // verilator lint_off UNUSEDSIGNAL
  logic remainder_carry_out;  // modular
  logic [SUM_WIDTH-1:0] remainder;  // the live notional is 96 bits wide
  // verilator lint_on UNUSEDSIGNAL

  assign notional_wide = SUM_WIDTH'(live_before.open_notional);

  always_comb begin
    logic [SUM_WIDTH-1:0] x;
    logic [SUM_WIDTH-1:0] y;
    x = ~release_l2.sum;
    y = ~release_l2.carry;
    remainder_sum = notional_wide ^ x ^ y;
    remainder_carry = {
      (notional_wide[SUM_WIDTH-2:0] & x[SUM_WIDTH-2:0])
        | (notional_wide[SUM_WIDTH-2:0] & y[SUM_WIDTH-2:0]) | (x[SUM_WIDTH-2:0] & y[SUM_WIDTH-2:0]),
      1'b1
    };
  end

  erd_prefix_add #(
      .WIDTH(SUM_WIDTH)
  ) u_remainder (
      .a        (remainder_sum),
      .b        (remainder_carry),
      .carry_in (1'b1),
      .sum      (remainder),
      .carry_out(remainder_carry_out)
  );

  always_ff @(posedge clk) begin
    if (stage_l2) live_notional_l3 <= remainder[NOTIONAL_WIDTH-1:0];
  end

endmodule
