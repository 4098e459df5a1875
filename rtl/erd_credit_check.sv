// Credit limit and overflow compares on the forwarded account notionals.
module erd_credit_check
  import erd_pkg::*;
(
    input  logic [NOTIONAL_WIDTH-1:0] open_notional,
    input  logic [NOTIONAL_WIDTH-1:0] executed_notional,
    input  logic [NOTIONAL_WIDTH-1:0] new_reservation,
    input  logic [NOTIONAL_WIDTH-1:0] old_reservation,
    input  logic [NOTIONAL_WIDTH-1:0] credit_limit,
    output logic                      increase,           // new reservation above the old one
    output logic                      over_limit,
    output logic                      overflow            // sum reaches 2^96
);

  // Three bits above the notional hold the sign and two carries of the four-term sum.
  localparam int SUM_WIDTH = NOTIONAL_WIDTH + 3;
  localparam int ROWS = 5;
  localparam logic [SUM_WIDTH-1:0] MINUS_OVERFLOW = -(SUM_WIDTH'(1) << NOTIONAL_WIDTH);

  function automatic logic [SUM_WIDTH-1:0] widen(input logic [NOTIONAL_WIDTH-1:0] value);
    return SUM_WIDTH'(value);
  endfunction

  // INCREASE
  // verilator lint_off UNUSEDSIGNAL
  logic [NOTIONAL_WIDTH-1:0] increase_difference;  // only the carry out is used
  logic [SUM_WIDTH-1:0] limit_sum;  // only the sign is used
  logic [SUM_WIDTH-1:0] overflow_sum;  // only the sign is used
  logic limit_carry_out;  // the sign comes from the top sum bit
  logic overflow_carry_out;  // the sign comes from the top sum bit
  // verilator lint_on UNUSEDSIGNAL

  // new + ~old carries out exactly when new > old
  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_increase (
      .a        (new_reservation),
      .b        (~old_reservation),
      .carry_in (1'b0),
      .sum      (increase_difference),
      .carry_out(increase)
  );

  // CARRY-SAVE SUMS
  // Dadda carry-save compression (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 6.2) leaves one carry-propagate sign per compare. The inverted terms are -x-1,
  // and the carry in puts back the missing one.
  logic [SUM_WIDTH-1:0] limit_rows[ROWS];
  logic [SUM_WIDTH-1:0] overflow_rows[ROWS];
  logic [SUM_WIDTH-1:0] limit_save_sum;
  logic [SUM_WIDTH-1:0] limit_save_carry;
  logic [SUM_WIDTH-1:0] overflow_save_sum;
  logic [SUM_WIDTH-1:0] overflow_save_carry;

  // open + executed + new - old - limit - 1 >= 0
  assign limit_rows[0] = widen(open_notional);
  assign limit_rows[1] = widen(executed_notional);
  assign limit_rows[2] = widen(new_reservation);
  assign limit_rows[3] = ~widen(old_reservation);
  assign limit_rows[4] = ~widen(credit_limit);

  // open + executed + new - old - 2^96 >= 0
  assign overflow_rows[0] = widen(open_notional);
  assign overflow_rows[1] = widen(executed_notional);
  assign overflow_rows[2] = widen(new_reservation);
  assign overflow_rows[3] = ~widen(old_reservation);
  assign overflow_rows[4] = MINUS_OVERFLOW;

  erd_dadda_tree #(
      .ROWS (ROWS),
      .WIDTH(SUM_WIDTH)
  ) u_limit_tree (
      .rows (limit_rows),
      .sum  (limit_save_sum),
      .carry(limit_save_carry)
  );

  erd_dadda_tree #(
      .ROWS (ROWS),
      .WIDTH(SUM_WIDTH)
  ) u_overflow_tree (
      .rows (overflow_rows),
      .sum  (overflow_save_sum),
      .carry(overflow_save_carry)
  );

  // SIGNS
  erd_prefix_add #(
      .WIDTH(SUM_WIDTH)
  ) u_limit_sign (
      .a        (limit_save_sum),
      .b        (limit_save_carry),
      .carry_in (1'b1),
      .sum      (limit_sum),
      .carry_out(limit_carry_out)
  );

  erd_prefix_add #(
      .WIDTH(SUM_WIDTH)
  ) u_overflow_sign (
      .a        (overflow_save_sum),
      .b        (overflow_save_carry),
      .carry_in (1'b1),
      .sum      (overflow_sum),
      .carry_out(overflow_carry_out)
  );

  assign over_limit = !limit_sum[SUM_WIDTH-1];
  assign overflow   = !overflow_sum[SUM_WIDTH-1];

endmodule
