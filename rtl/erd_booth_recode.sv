// Radix-4 Booth recoder for one multiplier operand.
module erd_booth_recode #(
    parameter int WIDTH = 24,
    parameter bit SIGNED = 1'b0,
    // An unsigned operand needs one more digit to hold its zero sign bit.
    localparam int DIGITS = SIGNED ? (WIDTH + 1) / 2 : WIDTH / 2 + 1,
    localparam int DIGIT_BITS = 3
) (
    input  logic [ WIDTH-1:0]                 multiplier,
    output logic [DIGITS-1:0][DIGIT_BITS-1:0] digits
);

  // DIGIT ENCODING {negate, two, one}
  // Zero is always 3'b000, so a set negate bit marks a nonzero negative digit.
  localparam int DIGIT_ONE = 0;
  localparam int DIGIT_TWO = 1;
  localparam int DIGIT_NEGATE = 2;
  localparam int EXTENDED_WIDTH = 2 * DIGITS + 1;
  localparam int PAD_WIDTH = EXTENDED_WIDTH - WIDTH - 1;

  logic [EXTENDED_WIDTH-1:0] extended;

  // SIGN EXTENSION AND IMPLIED LOW ZERO
  assign extended[WIDTH:0] = {multiplier, 1'b0};
  if (PAD_WIDTH > 0) begin : g_pad
    assign extended[EXTENDED_WIDTH-1:WIDTH+1] = {PAD_WIDTH{SIGNED ? multiplier[WIDTH-1] : 1'b0}};
  end

  // OVERLAPPING TRIPLETS
  for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
    logic [2:0] triplet;

    assign triplet = extended[2*digit+:3];
    assign digits[digit][DIGIT_ONE] = triplet[1] ^ triplet[0];
    assign digits[digit][DIGIT_TWO] = (triplet == 3'b011) | (triplet == 3'b100);
    assign digits[digit][DIGIT_NEGATE] = triplet[2] & ~(triplet[1] & triplet[0]);
  end

endmodule
