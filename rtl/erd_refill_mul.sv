// Token bucket refill product, elapsed time times rate, saturated to the refill width.
module erd_refill_mul
  import erd_pkg::*;
#(
    parameter  int ELAPSED_WIDTH = TOKEN_WIDTH + 2,
    localparam int REFILL_WIDTH  = TOKEN_WIDTH + 1
) (
    input  logic                     clk,
    input  logic                     load,     // take the operands into the tree stage
    input  logic [ELAPSED_WIDTH-1:0] elapsed,
    input  logic [   RATE_WIDTH-1:0] rate,
    output logic [ REFILL_WIDTH-1:0] refill    // a cycle after load
);

  localparam int PRODUCT_WIDTH = ELAPSED_WIDTH + RATE_WIDTH;
  localparam int DIGITS = RATE_WIDTH / 2 + 1;
  localparam int DIGIT_BITS = 3;

  // Radix-4 Booth rows and Dadda compression after High-Performance Superscalar CPU:
  // Microarchitecture Analysis and Design, section 6.2. The whole tree sits in the load cycle and
  // the carry-propagate add with the saturation in the next, which is the split that lets the
  // account refill follow the bucket time by three cycles.
  logic [       DIGITS-1:0][DIGIT_BITS-1:0] digits;
  logic [PRODUCT_WIDTH-1:0]                 rows         [DIGITS];
  logic [PRODUCT_WIDTH-1:0]                 tree_sum;
  logic [PRODUCT_WIDTH-1:0]                 tree_carry;
  logic [PRODUCT_WIDTH-1:0]                 tree_sum_q;
  logic [PRODUCT_WIDTH-1:0]                 tree_carry_q;
  logic [PRODUCT_WIDTH-1:0]                 product;

  // TREE STAGE
  erd_booth_recode #(
      .WIDTH (RATE_WIDTH),
      .SIGNED(1'b0)
  ) u_recode (
      .multiplier(rate),
      .digits    (digits)
  );

  erd_booth_pp #(
      .A_WIDTH (ELAPSED_WIDTH),
      .A_SIGNED(1'b0),
      .B_WIDTH (RATE_WIDTH),
      .B_SIGNED(1'b0)
  ) u_rows (
      .digits      (digits),
      .multiplicand(elapsed),
      .rows        (rows)
  );

  erd_dadda_tree #(
      .ROWS (DIGITS),
      .WIDTH(PRODUCT_WIDTH)
  ) u_tree (
      .rows (rows),
      .sum  (tree_sum),
      .carry(tree_carry)
  );

  always_ff @(posedge clk) begin
    if (load) tree_sum_q <= tree_sum;
    if (load) tree_carry_q <= tree_carry;
  end

  // ADD AND SATURATE
  erd_prefix_add #(
      .WIDTH(PRODUCT_WIDTH)
  ) u_add (
      .a        (tree_sum_q),
      .b        (tree_carry_q),
      .carry_in (1'b0),
      .sum      (product),
      // The sum and carry pair is exact only modulo 2^PRODUCT_WIDTH.
      // verilator lint_off PINCONNECTEMPTY
      .carry_out()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign refill = product[PRODUCT_WIDTH-1:REFILL_WIDTH] != '0 ? '1 : product[REFILL_WIDTH-1:0];

endmodule
