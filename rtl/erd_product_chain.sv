// Two dependent products on one Booth multiplier, with an optional single product between them.
module erd_product_chain #(
    parameter int A_WIDTH = 64,
    parameter int B_WIDTH = 32,
    parameter int CARRY_SHIFT = 0,
    parameter int STAGES = 3,
    localparam int PRODUCT_WIDTH = A_WIDTH + B_WIDTH
) (
    input logic clk,
    input logic rst_n,

    // FIRST PRODUCT
    input logic               first_issue,
    input logic [A_WIDTH-1:0] first_a,
    input logic [B_WIDTH-1:0] first_b,

    // SECOND PRODUCT, first product shifted down by CARRY_SHIFT times second_b
    input logic               second_slot,
    input logic [B_WIDTH-1:0] second_b,

    // SINGLE PRODUCT
    input logic               single_issue,
    input logic [A_WIDTH-1:0] single_a,
    input logic [B_WIDTH-1:0] single_b,

    output logic                     product_valid,
    output logic [PRODUCT_WIDTH-1:0] product
);

  logic               mul_valid;
  logic [A_WIDTH-1:0] mul_a;
  logic [B_WIDTH-1:0] mul_b;

  if (CARRY_SHIFT < 0 || PRODUCT_WIDTH - CARRY_SHIFT < A_WIDTH) begin : g_shift_check
    $error("erd_product_chain: the shifted first product must fill the multiplicand");
  end

  // OPERAND SELECT
  // The second product is issued only when the first one is on the output in its slot, so the
  // first window after reset makes no second product.
  always_comb begin
    mul_valid = 1'b0;
    mul_a = first_a;
    mul_b = first_b;
    if (second_slot && product_valid) begin
      mul_valid = 1'b1;
      mul_a = product[CARRY_SHIFT+:A_WIDTH];
      mul_b = second_b;
    end else if (first_issue) begin
      mul_valid = 1'b1;
    end else if (single_issue) begin
      mul_valid = 1'b1;
      mul_a = single_a;
      mul_b = single_b;
    end
  end

  // MULTIPLIER
  erd_booth_mul #(
      .A_WIDTH (A_WIDTH),
      .B_WIDTH (B_WIDTH),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (STAGES)
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mul_valid),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_valid  (product_valid),
      .out_product(product)
  );

endmodule
