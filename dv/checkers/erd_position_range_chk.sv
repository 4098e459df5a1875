module erd_position_range_chk
  import erd_pkg::*;
#(
    localparam int OUTCOMES = 2,
    localparam int FIELDS = 3,
    localparam int W = POSITION_WIDTH + 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PHASES-1:0] phase,

    // WIDE SUMS OF THE IMAGES, order net, open buy and open sell, then the report's per outcome
    input logic [FIELDS-1:0][W-1:0] order_sum,
    input logic [OUTCOMES-1:0][FIELDS-1:0][W-1:0] report_sum,

    // IMAGES
    input logic signed [POSITION_WIDTH-1:0] order_net,
    input logic signed [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_net,
    input logic [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_buy,
    input logic [OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_sell,

    // ORDER CHECKS
    input logic checked_position,
    input logic order_sell,
    input logic long_over,
    input logic short_over,

    // ROUND FLAGS and their copies for the sums of the order's image
    input logic order_moves,
    input logic report_into_order,
    input logic [ORDER_IMAGE_SUMS-1:0] order_moves_copy,
    input logic [ORDER_IMAGE_SUMS-1:0] report_into_order_copy
);

  localparam int NET = 0;
  localparam int BUY = 1;
  localparam int SELL = 2;
  localparam logic [POSITION_WIDTH-1:0] NET_MAX = {1'b0, {(POSITION_WIDTH - 1) {1'b1}}};
  localparam logic [POSITION_WIDTH-1:0] NET_MIN = {1'b1, {(POSITION_WIDTH - 1) {1'b0}}};

  function automatic logic signed_fits(input logic [W-1:0] value);
    return value[W-1:POSITION_WIDTH-1] == '0 || value[W-1:POSITION_WIDTH-1] == '1;
  endfunction

  function automatic logic open_above(input logic [W-1:0] value);
    return !value[W-1] && value[W-2:POSITION_WIDTH] != '0;
  endfunction

  function automatic logic [POSITION_WIDTH-1:0] net_expected(input logic [W-1:0] value);
    if (signed_fits(value)) return value[POSITION_WIDTH-1:0];
    return value[W-1] ? NET_MIN : NET_MAX;
  endfunction

  function automatic logic [POSITION_WIDTH-1:0] open_expected(input logic [W-1:0] value);
    if (value[W-1]) return '0;
    if (open_above(value)) return '1;
    return value[POSITION_WIDTH-1:0];
  endfunction

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // The L2 images load in phase 2. A value past its range is held at the nearer bound, never
  // wrapped into the 48 bits.
  order_net_limited_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase[2] |-> order_net == net_expected(
      order_sum[NET]
  ));

  for (genvar outcome = 0; outcome < OUTCOMES; outcome++) begin : g_outcome
    report_net_limited_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[2] |-> report_net[outcome] == net_expected(
        report_sum[outcome][NET]
    ));
    report_open_buy_limited_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[2] |-> report_open_buy[outcome] == open_expected(
        report_sum[outcome][BUY]
    ));
    report_open_sell_limited_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[2] |-> report_open_sell[outcome] == open_expected(
        report_sum[outcome][SELL]
    ));
  end

  // An order that passes its limit compare never needs its open quantity limited, because the
  // limits in use stay within the signed range of net.
  passed_long_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase[2] && checked_position && !order_sell && !long_over |-> !open_above(
      order_sum[BUY]
  ));
  passed_short_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase[2] && checked_position && order_sell && !short_over |-> !open_above(
      order_sum[SELL]
  ));

  // Every copy holds the value of its flag in every cycle.
  round_copies_match_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_moves_copy == {ORDER_IMAGE_SUMS{order_moves}}
      && report_into_order_copy == {ORDER_IMAGE_SUMS{report_into_order}});

  // verilator lint_on SYNCASYNCNET

endmodule
