// Pipelined radix-4 Booth multiplier with one product per cycle.
module erd_booth_mul #(
    parameter int A_WIDTH = 72,
    parameter int B_WIDTH = 24,
    parameter bit A_SIGNED = 1'b0,
    parameter bit B_SIGNED = 1'b0,
    parameter int STAGES = 3,
    localparam int PRODUCT_WIDTH = A_WIDTH + B_WIDTH
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic [      A_WIDTH-1:0] in_a,
    input  logic [      B_WIDTH-1:0] in_b,
    output logic                     out_valid,
    output logic [PRODUCT_WIDTH-1:0] out_product
);

  // Radix-4 Booth digits of in_b, carry-save compression and one carry-propagate add, after
  // High-Performance Superscalar CPU: Microarchitecture Analysis and Design, section 6.2.
  localparam int DIGITS = B_SIGNED ? (B_WIDTH + 1) / 2 : B_WIDTH / 2 + 1;
  localparam int DIGIT_BITS = 3;
  localparam int ROWS = DIGITS + (B_SIGNED ? 1 : 0);
  localparam int LOW_ROWS = (ROWS + 1) / 2;
  localparam int HIGH_ROWS = ROWS - LOW_ROWS;
  localparam int SPLIT_ROWS = 4;

  logic [       DIGITS-1:0][DIGIT_BITS-1:0] recode_digits;

  logic                                     pp_valid;
  logic [       DIGITS-1:0][DIGIT_BITS-1:0] pp_digits;
  logic [      A_WIDTH-1:0]                 pp_multiplicand;
  logic [PRODUCT_WIDTH-1:0]                 pp_rows           [      ROWS];
  logic [PRODUCT_WIDTH-1:0]                 pp_low_rows       [  LOW_ROWS];
  logic [PRODUCT_WIDTH-1:0]                 pp_high_rows      [ HIGH_ROWS];

  logic [PRODUCT_WIDTH-1:0]                 split_merge_rows  [SPLIT_ROWS];
  logic                                     split_valid_q;
  logic [PRODUCT_WIDTH-1:0]                 split_merge_rows_q[SPLIT_ROWS];

  logic [PRODUCT_WIDTH-1:0]                 merge_sum;
  logic [PRODUCT_WIDTH-1:0]                 merge_carry;
  logic                                     merge_valid_q;
  logic [PRODUCT_WIDTH-1:0]                 merge_add_sum_q;
  logic [PRODUCT_WIDTH-1:0]                 merge_add_carry_q;

  logic [PRODUCT_WIDTH-1:0]                 add_product;

  if (STAGES != 3 && STAGES != 4) begin : g_stages_check
    $error("erd_booth_mul supports STAGES of 3 or 4");
  end

  // RECODE
  erd_booth_recode #(
      .WIDTH (B_WIDTH),
      .SIGNED(B_SIGNED)
  ) u_recode (
      .multiplier(in_b),
      .digits    (recode_digits)
  );

  // With four stages the digits and multiplicand are registered ahead of the row select,
  // which leaves nearly the whole first cycle to the logic that drives in_a and in_b.
  if (STAGES == 4) begin : g_recode_stage
    logic                               recode_valid_q;
    logic [ DIGITS-1:0][DIGIT_BITS-1:0] recode_pp_digits_q;
    logic [A_WIDTH-1:0]                 in_pp_multiplicand_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) recode_valid_q <= 1'b0;
      else recode_valid_q <= in_valid;
    end

    always_ff @(posedge clk) begin
      if (in_valid) recode_pp_digits_q <= recode_digits;
      if (in_valid) in_pp_multiplicand_q <= in_a;
    end

    assign pp_valid        = recode_valid_q;
    assign pp_digits       = recode_pp_digits_q;
    assign pp_multiplicand = in_pp_multiplicand_q;
  end else begin : g_recode_direct
    assign pp_valid        = in_valid;
    assign pp_digits       = recode_digits;
    assign pp_multiplicand = in_a;
  end

  // PARTIAL PRODUCTS
  erd_booth_pp #(
      .A_WIDTH (A_WIDTH),
      .A_SIGNED(A_SIGNED),
      .B_WIDTH (B_WIDTH),
      .B_SIGNED(B_SIGNED)
  ) u_pp (
      .digits      (pp_digits),
      .multiplicand(pp_multiplicand),
      .rows        (pp_rows)
  );

  // SPLIT TREES
  // Each half of the rows is compressed on its own, so the first tree stage ends at four rows.
  for (genvar row = 0; row < LOW_ROWS; row++) begin : g_low_rows
    assign pp_low_rows[row] = pp_rows[row];
  end

  for (genvar row = 0; row < HIGH_ROWS; row++) begin : g_high_rows
    assign pp_high_rows[row] = pp_rows[LOW_ROWS+row];
  end

  erd_dadda_tree #(
      .ROWS (LOW_ROWS),
      .WIDTH(PRODUCT_WIDTH)
  ) u_low_tree (
      .rows (pp_low_rows),
      .sum  (split_merge_rows[0]),
      .carry(split_merge_rows[1])
  );

  erd_dadda_tree #(
      .ROWS (HIGH_ROWS),
      .WIDTH(PRODUCT_WIDTH)
  ) u_high_tree (
      .rows (pp_high_rows),
      .sum  (split_merge_rows[2]),
      .carry(split_merge_rows[3])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) split_valid_q <= 1'b0;
    else split_valid_q <= pp_valid;
  end

  always_ff @(posedge clk) begin
    if (pp_valid) split_merge_rows_q <= split_merge_rows;
  end

  // MERGE TREE
  erd_dadda_tree #(
      .ROWS (SPLIT_ROWS),
      .WIDTH(PRODUCT_WIDTH)
  ) u_merge_tree (
      .rows (split_merge_rows_q),
      .sum  (merge_sum),
      .carry(merge_carry)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_valid_q <= 1'b0;
    else merge_valid_q <= split_valid_q;
  end

  always_ff @(posedge clk) begin
    if (split_valid_q) merge_add_sum_q <= merge_sum;
    if (split_valid_q) merge_add_carry_q <= merge_carry;
  end

  // FINAL ADD
  erd_prefix_add #(
      .WIDTH(PRODUCT_WIDTH)
  ) u_add (
      .a        (merge_add_sum_q),
      .b        (merge_add_carry_q),
      .carry_in (1'b0),
      .sum      (add_product),
      // The carry out is dropped because the sum and carry pair is exact only modulo
      // 2^PRODUCT_WIDTH.
      // verilator lint_off PINCONNECTEMPTY
      .carry_out()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= merge_valid_q;
  end

  always_ff @(posedge clk) begin
    if (merge_valid_q) out_product <= add_product;
  end

endmodule
