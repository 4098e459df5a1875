// Credit used and worst-case position of one event, before and after, for its audit record.
module erd_exposure_figures
  import erd_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  logic            sell,             // side the event touches
    input  position_entry_t position_before,  // numbers only
    input  position_entry_t position_after,   // numbers only
    input  account_state_t  account_before,   // notionals only
    input  account_state_t  account_after,    // notionals only
    // verilator lint_on UNUSEDSIGNAL
    output audit_figures_t  figures
);

  localparam int POSITION_SUM_WIDTH = POSITION_WIDTH + 3;
  localparam logic [NOTIONAL_WIDTH-1:0] NOTIONAL_MAX = '1;

  // CREDIT USED
  logic [NOTIONAL_WIDTH-1:0] credit_before_sum;
  logic [NOTIONAL_WIDTH-1:0] credit_after_sum;
  logic credit_before_carry;
  logic credit_after_carry;

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_credit_before (
      .a        (account_before.open_notional),
      .b        (account_before.executed_notional),
      .carry_in (1'b0),
      .sum      (credit_before_sum),
      .carry_out(credit_before_carry)
  );

  erd_prefix_add #(
      .WIDTH(NOTIONAL_WIDTH)
  ) u_credit_after (
      .a        (account_after.open_notional),
      .b        (account_after.executed_notional),
      .carry_in (1'b0),
      .sum      (credit_after_sum),
      .carry_out(credit_after_carry)
  );

  assign figures.credit_before = credit_before_carry ? NOTIONAL_MAX : credit_before_sum;
  assign figures.credit_after  = credit_after_carry ? NOTIONAL_MAX : credit_after_sum;

  // WORST-CASE POSITION
  // buy side net + open buy, sell side open sell - net
  logic [POSITION_SUM_WIDTH-1:0] side_before;
  logic [POSITION_SUM_WIDTH-1:0] side_after;
  logic [POSITION_SUM_WIDTH-1:0] net_before;
  logic [POSITION_SUM_WIDTH-1:0] net_after;
  logic [POSITION_SUM_WIDTH-1:0] position_before_sum;
  logic [POSITION_SUM_WIDTH-1:0] position_after_sum;

  // verilator lint_off UNUSEDSIGNAL
  logic position_before_carry;  // the sum is wide enough to hold every carry
  logic position_after_carry;  // the sum is wide enough to hold every carry
  // verilator lint_on UNUSEDSIGNAL

  assign side_before = POSITION_SUM_WIDTH'(sell ? position_before.open_sell
                                                : position_before.open_buy);
  assign side_after = POSITION_SUM_WIDTH'(sell ? position_after.open_sell : position_after.open_buy);
  assign net_before = sell ? ~POSITION_SUM_WIDTH'(position_before.net)
                           : POSITION_SUM_WIDTH'(position_before.net);
  assign net_after = sell ? ~POSITION_SUM_WIDTH'(position_after.net)
                          : POSITION_SUM_WIDTH'(position_after.net);

  erd_prefix_add #(
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_position_before (
      .a        (side_before),
      .b        (net_before),
      .carry_in (sell),
      .sum      (position_before_sum),
      .carry_out(position_before_carry)
  );

  erd_prefix_add #(
      .WIDTH(POSITION_SUM_WIDTH)
  ) u_position_after (
      .a        (side_after),
      .b        (net_after),
      .carry_in (sell),
      .sum      (position_after_sum),
      .carry_out(position_after_carry)
  );

  function automatic logic [POSITION_WIDTH-1:0] signed_clamp(
      input logic [POSITION_SUM_WIDTH-1:0] value);
    logic [POSITION_SUM_WIDTH-POSITION_WIDTH:0] top;
    top = value[POSITION_SUM_WIDTH-1:POSITION_WIDTH-1];
    if (top != '0 && top != '1) return value[POSITION_SUM_WIDTH-1] ? POSITION_MIN : POSITION_MAX;
    return value[POSITION_WIDTH-1:0];
  endfunction

  assign figures.position_before = signed_clamp(position_before_sum);
  assign figures.position_after  = signed_clamp(position_after_sum);

endmodule
