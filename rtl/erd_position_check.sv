// Worst-case long and short compares on the forwarded position entry.
module erd_position_check
  import erd_pkg::*;
(
    input  logic signed [POSITION_WIDTH-1:0] net,
    input  logic        [POSITION_WIDTH-1:0] open_buy,
    input  logic        [POSITION_WIDTH-1:0] open_sell,
    input  logic        [QUANTITY_WIDTH-1:0] new_reservation,
    input  logic        [QUANTITY_WIDTH-1:0] old_reservation,
    input  logic        [POSITION_WIDTH-1:0] long_limit,
    input  logic        [POSITION_WIDTH-1:0] short_limit,
    output logic                             increase,         // new reservation above the old one
    output logic                             long_over,
    output logic                             short_over,
    output logic                             short_positive    // worst-case short above zero
);

  localparam int SUM_WIDTH = POSITION_WIDTH + 3;
  localparam int LIMIT_ROWS = 5;
  localparam int SHORT_ROWS = 6;
  localparam int POSITIVE_ROWS = 4;
  localparam logic [SUM_WIDTH-1:0] ONE = SUM_WIDTH'(1);

  logic [SUM_WIDTH-1:0] net_wide;
  logic [SUM_WIDTH-1:0] buy_wide;
  logic [SUM_WIDTH-1:0] sell_wide;
  logic [SUM_WIDTH-1:0] new_wide;
  logic [SUM_WIDTH-1:0] old_wide;

  assign net_wide  = SUM_WIDTH'(net);
  assign buy_wide  = SUM_WIDTH'(open_buy);
  assign sell_wide = SUM_WIDTH'(open_sell);
  assign new_wide  = SUM_WIDTH'(new_reservation);
  assign old_wide  = SUM_WIDTH'(old_reservation);

  // INCREASE
  // verilator lint_off UNUSEDSIGNAL
  logic [QUANTITY_WIDTH-1:0] increase_difference;  // only the carry out is used
  logic [SUM_WIDTH-1:0] long_sum;  // only the sign is used
  logic [SUM_WIDTH-1:0] short_sum;  // only the sign is used
  logic [SUM_WIDTH-1:0] positive_sum;  // only the sign is used
  logic long_carry_out;  // sign comes from the top sum bit
  logic short_carry_out;  // sign comes from the top sum bit
  logic positive_carry_out;  // sign comes from the top sum bit
  // verilator lint_on UNUSEDSIGNAL

  erd_prefix_add #(
      .WIDTH(QUANTITY_WIDTH)
  ) u_increase (
      .a        (new_reservation),
      .b        (~old_reservation),
      .carry_in (1'b0),
      .sum      (increase_difference),
      .carry_out(increase)
  );

  // CARRY-SAVE ROWS
  // Inverted terms are -x-1. The carry in and the constant row put back the missing ones, so each
  // sum is the compared value minus one and its sign is clear exactly when the value is above zero.
  logic [SUM_WIDTH-1:0] long_rows[LIMIT_ROWS];
  logic [SUM_WIDTH-1:0] short_rows[SHORT_ROWS];
  logic [SUM_WIDTH-1:0] positive_rows[POSITIVE_ROWS];

  // net + open buy + new - old - long limit
  assign long_rows[0] = net_wide;
  assign long_rows[1] = buy_wide;
  assign long_rows[2] = new_wide;
  assign long_rows[3] = ~old_wide;
  assign long_rows[4] = ~SUM_WIDTH'(long_limit);

  // open sell + new - old - net - short limit
  assign short_rows[0] = sell_wide;
  assign short_rows[1] = new_wide;
  assign short_rows[2] = ~old_wide;
  assign short_rows[3] = ~net_wide;
  assign short_rows[4] = ~SUM_WIDTH'(short_limit);
  assign short_rows[5] = ONE;

  // open sell + new - old - net
  assign positive_rows[0] = sell_wide;
  assign positive_rows[1] = new_wide;
  assign positive_rows[2] = ~old_wide;
  assign positive_rows[3] = ~net_wide;

  logic [SUM_WIDTH-1:0] long_save_sum;
  logic [SUM_WIDTH-1:0] long_save_carry;
  logic [SUM_WIDTH-1:0] short_save_sum;
  logic [SUM_WIDTH-1:0] short_save_carry;
  logic [SUM_WIDTH-1:0] positive_save_sum;
  logic [SUM_WIDTH-1:0] positive_save_carry;

  erd_dadda_tree #(
      .ROWS (LIMIT_ROWS),
      .WIDTH(SUM_WIDTH)
  ) u_long_tree (
      .rows (long_rows),
      .sum  (long_save_sum),
      .carry(long_save_carry)
  );

  erd_dadda_tree #(
      .ROWS (SHORT_ROWS),
      .WIDTH(SUM_WIDTH)
  ) u_short_tree (
      .rows (short_rows),
      .sum  (short_save_sum),
      .carry(short_save_carry)
  );

  erd_dadda_tree #(
      .ROWS (POSITIVE_ROWS),
      .WIDTH(SUM_WIDTH)
  ) u_positive_tree (
      .rows (positive_rows),
      .sum  (positive_save_sum),
      .carry(positive_save_carry)
  );

  // SIGNS
  erd_prefix_add #(
      .WIDTH(SUM_WIDTH)
  ) u_long_sign (
      .a        (long_save_sum),
      .b        (long_save_carry),
      .carry_in (1'b1),
      .sum      (long_sum),
      .carry_out(long_carry_out)
  );

  erd_prefix_add #(
      .WIDTH(SUM_WIDTH)
  ) u_short_sign (
      .a        (short_save_sum),
      .b        (short_save_carry),
      .carry_in (1'b1),
      .sum      (short_sum),
      .carry_out(short_carry_out)
  );

  erd_prefix_add #(
      .WIDTH(SUM_WIDTH)
  ) u_positive_sign (
      .a        (positive_save_sum),
      .b        (positive_save_carry),
      .carry_in (1'b1),
      .sum      (positive_sum),
      .carry_out(positive_carry_out)
  );

  assign long_over      = !long_sum[SUM_WIDTH-1];
  assign short_over     = !short_sum[SUM_WIDTH-1];
  assign short_positive = !positive_sum[SUM_WIDTH-1];

endmodule
