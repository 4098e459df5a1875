// Radix-4 Booth partial-product rows with sign-encoded extension.
module erd_booth_pp #(
    parameter int A_WIDTH = 72,
    parameter bit A_SIGNED = 1'b0,
    parameter int B_WIDTH = 24,
    parameter bit B_SIGNED = 1'b0,
    parameter int PRODUCT_WIDTH = A_WIDTH + B_WIDTH,
    localparam int DIGITS = B_SIGNED ? (B_WIDTH + 1) / 2 : B_WIDTH / 2 + 1,
    localparam int DIGIT_BITS = 3,
    // Only a signed multiplier can have a negative top digit, which needs a row of its own.
    localparam int ROWS = DIGITS + (B_SIGNED ? 1 : 0)
) (
    input  logic [       DIGITS-1:0][DIGIT_BITS-1:0] digits,
    input  logic [      A_WIDTH-1:0]                 multiplicand,
    output logic [PRODUCT_WIDTH-1:0]                 rows        [ROWS]
);

  // DIGIT ENCODING {negate, two, one}, as produced by erd_booth_recode
  localparam int DIGIT_ONE = 0;
  localparam int DIGIT_TWO = 1;
  localparam int DIGIT_NEGATE = 2;

  // Signed span of 2 x multiplicand
  localparam int BODY_WIDTH = A_WIDTH + (A_SIGNED ? 1 : 2);

  logic [BODY_WIDTH-1:0] multiplicand_extended;

  if (DIGITS < 2) begin : g_width_check
    $error("erd_booth_pp needs at least two Booth digits");
  end

  if (A_SIGNED) begin : g_sign_extend
    assign multiplicand_extended = {
      {(BODY_WIDTH - A_WIDTH) {multiplicand[A_WIDTH-1]}}, multiplicand
    };
  end else begin : g_zero_extend
    assign multiplicand_extended = {{(BODY_WIDTH - A_WIDTH) {1'b0}}, multiplicand};
  end

  // DIGIT ROWS
  // Row r holds the body of digit r at column 2r. Its sign is folded into constant ones
  // (row 0 carries {~s, s, s}, later rows {1, ~s}, the top row ones up to the product
  // width), and the negate bit of digit r-1 sits at column 2r-2 below the body.
  for (genvar row = 0; row < DIGITS; row++) begin : g_row
    localparam int BASE = 2 * row;
    localparam int KEPT = (PRODUCT_WIDTH - BASE < BODY_WIDTH) ? PRODUCT_WIDTH - BASE : BODY_WIDTH;

    logic [KEPT-1:0] selected;
    logic [KEPT-1:0] body;

    assign selected = ({KEPT{digits[row][DIGIT_ONE]}} & multiplicand_extended[KEPT-1:0])
                    | ({KEPT{digits[row][DIGIT_TWO]}} & KEPT'({multiplicand_extended, 1'b0}));
    assign body = selected ^ {KEPT{digits[row][DIGIT_NEGATE]}};

    for (genvar column = 0; column < PRODUCT_WIDTH; column++) begin : g_column
      localparam int OFFSET = column - BASE;

      if (OFFSET >= 0 && OFFSET < BODY_WIDTH - 1) begin : g_body
        assign rows[row][column] = body[OFFSET];
      end else if (OFFSET == BODY_WIDTH - 1) begin : g_sign
        assign rows[row][column] = (row == 0) ? body[OFFSET] : ~body[OFFSET];
      end else if (row == 0 && OFFSET == BODY_WIDTH) begin : g_sign_copy
        assign rows[row][column] = body[BODY_WIDTH-1];
      end else if (row == 0 && OFFSET == BODY_WIDTH + 1) begin : g_sign_inverse
        assign rows[row][column] = ~body[BODY_WIDTH-1];
      end else if (row > 0 && (OFFSET == BODY_WIDTH || (row == DIGITS - 1 && OFFSET > BODY_WIDTH)))
      begin : g_one
        assign rows[row][column] = 1'b1;
      end else if (row > 0 && OFFSET == -2) begin : g_negate
        assign rows[row][column] = digits[row-1][DIGIT_NEGATE];
      end else begin : g_zero
        assign rows[row][column] = 1'b0;
      end
    end
  end

  // TOP DIGIT NEGATE
  if (B_SIGNED) begin : g_top_negate
    for (genvar column = 0; column < PRODUCT_WIDTH; column++) begin : g_column
      if (column == 2 * (DIGITS - 1)) begin : g_negate
        assign rows[DIGITS][column] = digits[DIGITS-1][DIGIT_NEGATE];
      end else begin : g_zero
        assign rows[DIGITS][column] = 1'b0;
      end
    end
  end

endmodule
