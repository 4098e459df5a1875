// Notional, alignment and collar products of both lanes, made ahead of the exposure loop.
module erd_notional_mul
  import erd_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // Only prices, quantities, the side and the product operands are read.
    // verilator lint_off UNUSEDSIGNAL
    input  lane_t            ingress_all_order_w2,
    input  lane_t            ingress_all_report_w2,
    input  instrument_row_t  tables_all_order_instrument_w2,
    input  instrument_row_t  tables_all_report_instrument_w2,
    input  ref_row_t         price_all_order_ref_w2,
    // verilator lint_on UNUSEDSIGNAL
    output static_products_t mul_eval_checks_w4,
    output order_products_t  mul_all_order_products_w4,
    output report_products_t mul_all_report_products_w4
);

  // SCHEDULE
  // Each multiplier runs one two-product chain per window. The first product is issued in phase 1
  // of W+2 from the operand registers and lands in phase 0 of W+3, where the second is issued. That
  // one lands in phase 3 of W+3, the last cycle before the results are registered for W+4. With
  // three stages there is no spare cycle in the chain, so a multiplier cannot take a second chain
  // and the four chains need four multipliers. The collar bound is a single product and takes
  // phase 2 of the tick multiplier.
  localparam int unsigned STAGES = 3;
  localparam int unsigned PHASE_SECOND = 0;  // also loads the operands
  localparam int unsigned PHASE_FIRST = 1;  // also scales the collar field
  localparam int unsigned PHASE_COLLAR = 2;
  localparam int unsigned PHASE_RESULTS = 3;

  // WIDTHS
  localparam int unsigned MULTIPLIER_FIELD_WIDTH = $bits(tables_all_order_instrument_w2.multiplier);
  localparam int unsigned TICK_SIZE_WIDTH = $bits(tables_all_order_instrument_w2.tick_size);
  localparam int unsigned LOT_SIZE_WIDTH = $bits(tables_all_order_instrument_w2.lot_size);
  localparam int unsigned COLLAR_FIELD_WIDTH = $bits(tables_all_order_instrument_w2.collar_buy);

  localparam int unsigned NOTIONAL_A_WIDTH = UNIT_NOTIONAL_WIDTH;
  localparam int unsigned NOTIONAL_B_WIDTH = QUANTITY_WIDTH;
  localparam int unsigned NOTIONAL_PRODUCT_WIDTH = NOTIONAL_A_WIDTH + NOTIONAL_B_WIDTH;

  localparam int unsigned TICK_A_WIDTH = TICK_RECIP_WIDTH;
  localparam int unsigned TICK_B_WIDTH = PRICE_WIDTH;
  localparam int unsigned TICK_PRODUCT_WIDTH = TICK_A_WIDTH + TICK_B_WIDTH;
  localparam int unsigned TICK_QUOTIENT_WIDTH = TICK_PRODUCT_WIDTH - TICK_RECIP_SHIFT;

  localparam int unsigned LOT_A_WIDTH = LOT_RECIP_WIDTH;
  localparam int unsigned LOT_B_WIDTH = QUANTITY_WIDTH;
  localparam int unsigned LOT_PRODUCT_WIDTH = LOT_A_WIDTH + LOT_B_WIDTH;
  localparam int unsigned LOT_QUOTIENT_WIDTH = LOT_PRODUCT_WIDTH - LOT_RECIP_SHIFT;

  localparam int unsigned SCALE_WIDTH = $bits(BPS_SCALE);
  localparam int unsigned SCALED_BPS_WIDTH = BPS_WIDTH + SCALE_WIDTH;
  localparam int unsigned COLLAR_PRODUCT_WIDTH = SCALED_BPS_WIDTH + PRICE_WIDTH;
  localparam int unsigned BOUND_WIDTH = COLLAR_PRODUCT_WIDTH - BPS_SHIFT;
  localparam int unsigned DISTANCE_WIDTH = PRICE_WIDTH + 2;  // signed difference of two prices
  localparam int unsigned COLLAR_COMPARE_WIDTH = BOUND_WIDTH + 1;

  if (PRICE_WIDTH + MULTIPLIER_FIELD_WIDTH > UNIT_NOTIONAL_WIDTH ||
      MULTIPLIER_FIELD_WIDTH > NOTIONAL_B_WIDTH ||
      NOTIONAL_PRODUCT_WIDTH != NOTIONAL_WIDTH) begin : g_notional_check
    $error("erd_notional_mul: notional operands do not fit the multiplier");
  end

  if (TICK_QUOTIENT_WIDTH > TICK_A_WIDTH || TICK_SIZE_WIDTH > TICK_B_WIDTH ||
      SCALED_BPS_WIDTH > TICK_A_WIDTH) begin : g_tick_check
    $error("erd_notional_mul: tick or collar operands do not fit the multiplier");
  end

  if (LOT_QUOTIENT_WIDTH > LOT_A_WIDTH || LOT_SIZE_WIDTH > LOT_B_WIDTH) begin : g_lot_check
    $error("erd_notional_mul: lot operands do not fit the multiplier");
  end

  if (BPS_WIDTH > COLLAR_FIELD_WIDTH || COLLAR_FIELD_WIDTH >= COLLAR_COMPARE_WIDTH ||
      DISTANCE_WIDTH >= COLLAR_COMPARE_WIDTH) begin : g_collar_check
    $error("erd_notional_mul: collar widths are inconsistent");
  end

  function automatic logic [PRICE_WIDTH-1:0] magnitude(input logic signed [PRICE_WIDTH-1:0] price);
    return price[PRICE_WIDTH-1] ? PRICE_WIDTH'(-price) : PRICE_WIDTH'(price);
  endfunction

  // BASIS-POINT SCALE TERMS
  function automatic int scale_term_count();
    int count = 0;
    for (int bit_index = 0; bit_index < SCALE_WIDTH; bit_index++) begin
      if (BPS_SCALE[bit_index]) count++;
    end
    return count;
  endfunction

  function automatic int scale_term_shift(int term);
    int seen = 0;
    int shift = 0;
    for (int bit_index = 0; bit_index < SCALE_WIDTH; bit_index++) begin
      if (BPS_SCALE[bit_index]) begin
        if (seen == term) shift = bit_index;
        seen++;
      end
    end
    return shift;
  endfunction

  localparam int unsigned SCALE_TERMS = scale_term_count();

  // PHASE
  logic        [                PHASES-1:0] phase_one_hot_q;

  // OPERANDS OF W+2
  logic                                     operand_load;
  logic                                     scale_load;
  logic                                     order_sell;
  logic        [    COLLAR_FIELD_WIDTH-1:0] order_collar_field;
  logic        [             BPS_WIDTH-1:0] collar_bps_field_w2;
  logic        [      SCALED_BPS_WIDTH-1:0] scale_rows               [SCALE_TERMS];
  logic        [      SCALED_BPS_WIDTH-1:0] scale_sum;
  logic        [      SCALED_BPS_WIDTH-1:0] scale_carry;
  logic        [      SCALED_BPS_WIDTH-1:0] scaled_bps;

  logic        [           PRICE_WIDTH-1:0] order_magnitude_w2;
  logic        [        QUANTITY_WIDTH-1:0] order_quantity_w2;
  logic        [MULTIPLIER_FIELD_WIDTH-1:0] order_multiplier_w2;
  logic        [      TICK_RECIP_WIDTH-1:0] tick_recip_w2;
  logic        [       TICK_SIZE_WIDTH-1:0] tick_size_w2;
  logic        [       LOT_RECIP_WIDTH-1:0] lot_recip_w2;
  logic        [        LOT_SIZE_WIDTH-1:0] lot_size_w2;
  logic        [           PRICE_WIDTH-1:0] reference_magnitude_w2;
  logic        [      SCALED_BPS_WIDTH-1:0] scaled_bps_w2;
  logic        [           PRICE_WIDTH-1:0] report_magnitude_w2;
  logic        [        QUANTITY_WIDTH-1:0] report_quantity_w2;
  logic        [MULTIPLIER_FIELD_WIDTH-1:0] report_multiplier_w2;

  // COLLAR DISTANCE
  logic signed [        DISTANCE_WIDTH-1:0] order_price_extended;
  logic signed [        DISTANCE_WIDTH-1:0] reference_price_extended;
  logic signed [        DISTANCE_WIDTH-1:0] collar_distance;
  logic signed [    COLLAR_FIELD_WIDTH-1:0] collar_step_bound;
  logic                                     collar_step_outside;

  // CARRIED INTO W+3
  logic                                     carry_load;
  logic        [           PRICE_WIDTH-1:0] order_magnitude_w3;
  logic        [        QUANTITY_WIDTH-1:0] order_quantity_w3;
  logic                                     tick_size_valid_w3;
  logic                                     lot_size_valid_w3;
  logic                                     collar_bps_w3;
  logic                                     collar_step_outside_w3;
  logic signed [        DISTANCE_WIDTH-1:0] collar_distance_w3;

  // PRODUCT CHAINS
  logic                                     first_issue;
  logic                                     collar_issue;
  logic                                     order_mul_out_valid;
  logic        [NOTIONAL_PRODUCT_WIDTH-1:0] order_mul_product;
  logic                                     report_mul_out_valid;
  logic        [NOTIONAL_PRODUCT_WIDTH-1:0] report_mul_product;
  logic                                     tick_mul_out_valid;
  logic        [    TICK_PRODUCT_WIDTH-1:0] tick_mul_product;
  logic                                     lot_mul_out_valid;
  logic        [     LOT_PRODUCT_WIDTH-1:0] lot_mul_product;

  // HELD RESULTS OF W+3
  logic                                     order_unit_hold;
  logic                                     report_unit_hold;
  logic        [   UNIT_NOTIONAL_WIDTH-1:0] order_unit_w3;
  logic        [   UNIT_NOTIONAL_WIDTH-1:0] report_unit_w3;
  logic                                     collar_hold;
  logic        [           BOUND_WIDTH-1:0] collar_bps_bound;
  logic signed [  COLLAR_COMPARE_WIDTH-1:0] collar_bps_limit;
  logic                                     collar_bps_outside;
  logic                                     collar_outside_w3;
  logic                                     results_load;
  logic        [        NOTIONAL_WIDTH-1:0] report_notional_w4;

  // PHASE
  // The unit keeps its own copy of the window phase, so no phase net comes in from ingress.
  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      // verilator lint_off PINCONNECTEMPTY
      .phase_q        (),                // only the one-hot decode is used
      // verilator lint_on PINCONNECTEMPTY
      .phase_one_hot_q(phase_one_hot_q)
  );

  assign operand_load = phase_one_hot_q[PHASE_SECOND];
  assign scale_load = phase_one_hot_q[PHASE_FIRST];
  assign first_issue = phase_one_hot_q[PHASE_FIRST];
  assign collar_issue = phase_one_hot_q[PHASE_COLLAR];
  assign carry_load = phase_one_hot_q[PHASE_RESULTS];

  // BASIS-POINT SCALE
  // BPS_SCALE is a constant, so b x BPS_SCALE is a fixed sum of shifted copies of b and needs no
  // multiplier slot. The field is registered first and scaled in phase 1, so the tree is not on a
  // path from another unit.
  assign order_sell = ingress_all_order_w2.side != SIDE_BUY;
  assign order_collar_field = order_sell ? tables_all_order_instrument_w2.collar_sell
                                         : tables_all_order_instrument_w2.collar_buy;

  for (genvar term = 0; term < SCALE_TERMS; term++) begin : g_scale_term
    localparam int unsigned SHIFT = scale_term_shift(term);

    assign scale_rows[term] = SCALED_BPS_WIDTH'(collar_bps_field_w2) << SHIFT;
  end

  erd_dadda_tree #(
      .ROWS (SCALE_TERMS),
      .WIDTH(SCALED_BPS_WIDTH)
  ) u_scale_tree (
      .rows (scale_rows),
      .sum  (scale_sum),
      .carry(scale_carry)
  );

  erd_prefix_add #(
      .WIDTH(SCALED_BPS_WIDTH)
  ) u_scale_add (
      .a        (scale_sum),
      .b        (scale_carry),
      .carry_in (1'b0),
      .sum      (scaled_bps),
      // verilator lint_off PINCONNECTEMPTY
      .carry_out()              // the scaled field always fits its width
      // verilator lint_on PINCONNECTEMPTY
  );

  // OPERAND REGISTERS
  always_ff @(posedge clk) begin
    if (operand_load) collar_bps_field_w2 <= order_collar_field[BPS_WIDTH-1:0];
    if (scale_load) scaled_bps_w2 <= scaled_bps;
  end

  always_ff @(posedge clk) begin
    if (operand_load) order_magnitude_w2 <= magnitude(ingress_all_order_w2.price);
    if (operand_load) order_quantity_w2 <= ingress_all_order_w2.quantity;
    if (operand_load) order_multiplier_w2 <= tables_all_order_instrument_w2.multiplier;
    if (operand_load) tick_recip_w2 <= tables_all_order_instrument_w2.tick_recip;
    if (operand_load) tick_size_w2 <= tables_all_order_instrument_w2.tick_size;
    if (operand_load) lot_recip_w2 <= tables_all_order_instrument_w2.lot_recip;
    if (operand_load) lot_size_w2 <= tables_all_order_instrument_w2.lot_size;
    if (operand_load) reference_magnitude_w2 <= magnitude(price_all_order_ref_w2.price);
    if (operand_load) report_magnitude_w2 <= magnitude(ingress_all_report_w2.price);
    if (operand_load) report_quantity_w2 <= ingress_all_report_w2.quantity;
    if (operand_load) report_multiplier_w2 <= tables_all_report_instrument_w2.multiplier;
  end

  // COLLAR IN INCREMENTS
  // Both sides test the same distance: price - ref for a buy and ref - price for a sell.
  assign order_price_extended = DISTANCE_WIDTH'(ingress_all_order_w2.price);
  assign reference_price_extended = DISTANCE_WIDTH'(price_all_order_ref_w2.price);
  assign collar_distance = order_sell ? reference_price_extended - order_price_extended
                                      : order_price_extended - reference_price_extended;
  assign collar_step_bound = order_collar_field;
  assign collar_step_outside = COLLAR_COMPARE_WIDTH'(collar_distance)
                             > COLLAR_COMPARE_WIDTH'(collar_step_bound);

  // CARRY INTO W+3
  always_ff @(posedge clk) begin
    if (carry_load) order_magnitude_w3 <= order_magnitude_w2;
    if (carry_load) order_quantity_w3 <= order_quantity_w2;
    if (carry_load) tick_size_valid_w3 <= tick_size_w2 != '0;
    if (carry_load) lot_size_valid_w3 <= lot_size_w2 != '0;
    if (carry_load) collar_bps_w3 <= tables_all_order_instrument_w2.collar_bps;
    if (carry_load) collar_step_outside_w3 <= collar_step_outside;
    if (carry_load) collar_distance_w3 <= collar_distance;
  end

  // ORDER NOTIONAL: U = |price| x multiplier, then N = quantity x U
  erd_product_chain #(
      .A_WIDTH    (NOTIONAL_A_WIDTH),
      .B_WIDTH    (NOTIONAL_B_WIDTH),
      .CARRY_SHIFT(0),
      .STAGES     (STAGES)
  ) u_order_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_issue  (first_issue),
      .first_a      (NOTIONAL_A_WIDTH'(order_magnitude_w2)),
      .first_b      (NOTIONAL_B_WIDTH'(order_multiplier_w2)),
      .second_slot  (operand_load),
      .second_b     (order_quantity_w2),
      .single_issue (1'b0),
      .single_a     ('0),
      .single_b     ('0),
      .product_valid(order_mul_out_valid),
      .product      (order_mul_product)
  );

  // REPORT NOTIONAL: same chain on the carried price and quantity
  erd_product_chain #(
      .A_WIDTH    (NOTIONAL_A_WIDTH),
      .B_WIDTH    (NOTIONAL_B_WIDTH),
      .CARRY_SHIFT(0),
      .STAGES     (STAGES)
  ) u_report_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_issue  (first_issue),
      .first_a      (NOTIONAL_A_WIDTH'(report_magnitude_w2)),
      .first_b      (NOTIONAL_B_WIDTH'(report_multiplier_w2)),
      .second_slot  (operand_load),
      .second_b     (report_quantity_w2),
      .single_issue (1'b0),
      .single_a     ('0),
      .single_b     ('0),
      .product_valid(report_mul_out_valid),
      .product      (report_mul_product)
  );

  // TICK: q = (|price| x tick_recip) >> TICK_RECIP_SHIFT, then q x tick_size, collar bound between
  erd_product_chain #(
      .A_WIDTH    (TICK_A_WIDTH),
      .B_WIDTH    (TICK_B_WIDTH),
      .CARRY_SHIFT(TICK_RECIP_SHIFT),
      .STAGES     (STAGES)
  ) u_tick_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_issue  (first_issue),
      .first_a      (tick_recip_w2),
      .first_b      (order_magnitude_w2),
      .second_slot  (operand_load),
      .second_b     (TICK_B_WIDTH'(tick_size_w2)),
      .single_issue (collar_issue),
      .single_a     (TICK_A_WIDTH'(scaled_bps_w2)),
      .single_b     (reference_magnitude_w2),
      .product_valid(tick_mul_out_valid),
      .product      (tick_mul_product)
  );

  // LOT: q = (quantity x lot_recip) >> LOT_RECIP_SHIFT, then q x lot_size
  erd_product_chain #(
      .A_WIDTH    (LOT_A_WIDTH),
      .B_WIDTH    (LOT_B_WIDTH),
      .CARRY_SHIFT(LOT_RECIP_SHIFT),
      .STAGES     (STAGES)
  ) u_lot_chain (
      .clk          (clk),
      .rst_n        (rst_n),
      .first_issue  (first_issue),
      .first_a      (lot_recip_w2),
      .first_b      (order_quantity_w2),
      .second_slot  (operand_load),
      .second_b     (LOT_B_WIDTH'(lot_size_w2)),
      .single_issue (1'b0),
      .single_a     ('0),
      .single_b     ('0),
      .product_valid(lot_mul_out_valid),
      .product      (lot_mul_product)
  );

  // UNIT NOTIONAL HOLD
  // U is on the multiplier output only until the second product lands, so it is kept for W+4.
  assign order_unit_hold  = operand_load && order_mul_out_valid;
  assign report_unit_hold = operand_load && report_mul_out_valid;

  always_ff @(posedge clk) begin
    if (order_unit_hold) order_unit_w3 <= order_mul_product[UNIT_NOTIONAL_WIDTH-1:0];
    if (report_unit_hold) report_unit_w3 <= report_mul_product[UNIT_NOTIONAL_WIDTH-1:0];
  end

  // COLLAR IN BASIS POINTS
  assign collar_bps_bound = tick_mul_product[BPS_SHIFT+:BOUND_WIDTH];
  assign collar_bps_limit = {1'b0, collar_bps_bound};
  assign collar_bps_outside = COLLAR_COMPARE_WIDTH'(collar_distance_w3) > collar_bps_limit;
  assign collar_hold = phase_one_hot_q[PHASE_FIRST] && tick_mul_out_valid;

  always_ff @(posedge clk) begin
    if (collar_hold)
      collar_outside_w3 <= collar_bps_w3 ? collar_bps_outside : collar_step_outside_w3;
  end

  // RESULTS FOR W+4
  // The multipliers start empty after reset, so the first window loads no results.
  assign results_load = carry_load && order_mul_out_valid && report_mul_out_valid
                     && tick_mul_out_valid && lot_mul_out_valid;

  always_ff @(posedge clk) begin
    if (results_load) mul_all_order_products_w4.notional <= order_mul_product;
    if (results_load) mul_all_order_products_w4.unit_notional <= order_unit_w3;
    if (results_load) report_notional_w4 <= report_mul_product;
    if (results_load) mul_all_report_products_w4.live_unit_notional <= report_unit_w3;
    if (results_load) begin
      mul_eval_checks_w4.tick_aligned <= tick_size_valid_w3
          && tick_mul_product == TICK_PRODUCT_WIDTH'(order_magnitude_w3);
    end
    if (results_load) begin
      mul_eval_checks_w4.lot_aligned <= lot_size_valid_w3
          && lot_mul_product == LOT_PRODUCT_WIDTH'(order_quantity_w3);
    end
    if (results_load) mul_eval_checks_w4.collar_outside <= collar_outside_w3;
  end

  // A report carries one price and one quantity, so its executed and live notionals are one
  // product.
  assign mul_all_report_products_w4.executed_notional = report_notional_w4;
  assign mul_all_report_products_w4.live_notional = report_notional_w4;

endmodule
