// Account token bucket refill, clamp and token take.
module erd_bucket_update
  import erd_pkg::*;
(
    input  logic [TOKEN_WIDTH-1:0] level,
    input  logic [  TOKEN_WIDTH:0] refill,
    input  logic [BURST_WIDTH-1:0] burst,
    input  logic [BURST_WIDTH-1:0] burst_less_one,
    input  logic                   burst_zero,
    output logic [TOKEN_WIDTH-1:0] level_kept,      // refilled and clamped
    output logic [TOKEN_WIDTH-1:0] level_taken,     // the same less one token
    output logic                   rate_low         // less than one token after the refill
);

  localparam int BUCKET_SUM_WIDTH = TOKEN_WIDTH + 3;
  localparam logic [TOKEN_WIDTH-1:0] ONE_TOKEN = TOKEN_WIDTH'(1) << TOKEN_FRACTION_WIDTH;
  localparam logic [BUCKET_SUM_WIDTH-1:0] MINUS_ONE_TOKEN = -BUCKET_SUM_WIDTH'(ONE_TOKEN);

  // Level plus refill, the same minus one token, and the clamp compare run side by side, so the
  // clamp is only a select. When clamped the level is the burst, and one token less is the burst
  // decremented above the fraction bits.
  logic [BUCKET_SUM_WIDTH-1:0] level_wide;
  logic [BUCKET_SUM_WIDTH-1:0] refill_wide;
  logic [BUCKET_SUM_WIDTH-1:0] burst_wide;
  logic [TOKEN_WIDTH-1:0] level_sum;
  logic [BUCKET_SUM_WIDTH-1:0] level_less_one;
  logic [BUCKET_SUM_WIDTH-1:0] clamp_difference;
  logic [BUCKET_SUM_WIDTH-1:0] clamp_rows[3];
  logic [BUCKET_SUM_WIDTH-1:0] token_rows[3];
  logic [BUCKET_SUM_WIDTH-1:0] clamp_save_sum;
  logic [BUCKET_SUM_WIDTH-1:0] clamp_save_carry;
  logic [BUCKET_SUM_WIDTH-1:0] token_save_sum;
  logic [BUCKET_SUM_WIDTH-1:0] token_save_carry;
  logic bucket_clamped;

  // verilator lint_off UNUSEDSIGNAL
  logic level_sum_carry;  // a sum past the token width is clamped to the burst
  logic clamp_carry;  // the sign comes from the top sum bit
  logic token_carry;  // the sign comes from the top sum bit
  // verilator lint_on UNUSEDSIGNAL

  assign level_wide = BUCKET_SUM_WIDTH'(level);
  assign refill_wide = BUCKET_SUM_WIDTH'(refill);
  assign burst_wide = BUCKET_SUM_WIDTH'({burst, {TOKEN_FRACTION_WIDTH{1'b0}}});

  assign clamp_rows[0] = level_wide;
  assign clamp_rows[1] = refill_wide;
  assign clamp_rows[2] = ~burst_wide;
  assign token_rows[0] = level_wide;
  assign token_rows[1] = refill_wide;
  assign token_rows[2] = MINUS_ONE_TOKEN;

  erd_prefix_add #(
      .WIDTH(TOKEN_WIDTH)
  ) u_level_sum (
      .a        (level),
      .b        (refill[TOKEN_WIDTH-1:0]),
      .carry_in (1'b0),
      .sum      (level_sum),
      .carry_out(level_sum_carry)
  );

  erd_dadda_tree #(
      .ROWS (3),
      .WIDTH(BUCKET_SUM_WIDTH)
  ) u_clamp_tree (
      .rows (clamp_rows),
      .sum  (clamp_save_sum),
      .carry(clamp_save_carry)
  );

  // level + refill - burst - 1 >= 0 means above the burst
  erd_prefix_add #(
      .WIDTH(BUCKET_SUM_WIDTH)
  ) u_clamp_sign (
      .a        (clamp_save_sum),
      .b        (clamp_save_carry),
      .carry_in (1'b0),
      .sum      (clamp_difference),
      .carry_out(clamp_carry)
  );

  erd_dadda_tree #(
      .ROWS (3),
      .WIDTH(BUCKET_SUM_WIDTH)
  ) u_token_tree (
      .rows (token_rows),
      .sum  (token_save_sum),
      .carry(token_save_carry)
  );

  erd_prefix_add #(
      .WIDTH(BUCKET_SUM_WIDTH)
  ) u_token_sum (
      .a        (token_save_sum),
      .b        (token_save_carry),
      .carry_in (1'b0),
      .sum      (level_less_one),
      .carry_out(token_carry)
  );

  assign bucket_clamped = !clamp_difference[BUCKET_SUM_WIDTH-1];
  assign level_kept = bucket_clamped ? {burst, {TOKEN_FRACTION_WIDTH{1'b0}}} : level_sum;
  assign level_taken = bucket_clamped ? {burst_less_one, {TOKEN_FRACTION_WIDTH{1'b0}}}
                                         : level_less_one[TOKEN_WIDTH-1:0];
  assign rate_low = bucket_clamped ? burst_zero : level_less_one[BUCKET_SUM_WIDTH-1];

endmodule
