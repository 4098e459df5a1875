// Position values of the round's images and the order's worst-case compares.
module erd_position_check
  import erd_pkg::*;
#(
    localparam int OUTCOMES = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    input position_entry_t order_base,  // the order's position before the round, numbers only
    input position_entry_t report_base,
    input reservation_t order_change,
    input reservation_t [OUTCOMES-1:0] report_change,
    // verilator lint_on UNUSEDSIGNAL
    input logic [QUANTITY_WIDTH-1:0] fill_quantity,
    input logic fill,

    // SHARING
    input logic order_moves,
    input logic report_first,
    input logic same_position,
    input logic same_entry,

    input logic [POSITION_WIDTH-1:0] long_limit,
    input logic [POSITION_WIDTH-1:0] short_limit,

    // VALUES AFTER, modulo 2^48
    output logic signed [POSITION_WIDTH-1:0]                     order_net,
    output logic        [POSITION_WIDTH-1:0]                     order_open_buy,
    output logic        [POSITION_WIDTH-1:0]                     order_open_sell,
    output logic signed [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_net,
    output logic        [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_buy,
    output logic        [      OUTCOMES-1:0][POSITION_WIDTH-1:0] report_open_sell,

    // ORDER CHECKS on its accept image
    output logic long_over,
    output logic short_over,
    output logic short_positive
);

  localparam int W = POSITION_WIDTH + 5;
  localparam int REJECT = 0;
  localparam int ACCEPT = 1;
  localparam int TERM_ROWS = 2;

  // TERMS
  // A quantity change is after + ~before with one in the constant, on the entry's side only. The
  // term functions read only a few fields of a reservation.
  // verilator lint_off UNUSEDSIGNAL
  typedef struct packed {
    logic [W-1:0] constant;
    logic [TERM_ROWS-1:0][W-1:0] rows;
  } term_t;

  function automatic term_t quantity_term(input reservation_t change,
                                          input logic [QUANTITY_WIDTH-1:0] prior,
                                          input logic included, input logic sell);
    term_t result;
    result = '0;
    if (included && change.applies && change.sell == sell) begin
      result.rows[0]  = W'(change.quantity_after);
      result.rows[1]  = ~W'(prior);
      result.constant = W'(1);
    end
    return result;
  endfunction

  // +f for a buy, ~f + 1 for a sell
  function automatic term_t fill_term(input reservation_t change, input logic included,
                                      input logic negate);
    term_t result;
    logic  sell;
    result = '0;
    sell   = change.sell ^ negate;
    if (included && change.applies && fill) begin
      result.rows[0]  = sell ? ~W'(fill_quantity) : W'(fill_quantity);
      result.constant = W'(sell);
    end
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [W-1:0] signed_widen(input logic [POSITION_WIDTH-1:0] value);
    return W'(signed'(value));
  endfunction

  // SHARED CHANGES
  logic report_into_order;
  logic report_quantity_into_order;
  logic order_into_report;
  logic [QUANTITY_WIDTH-1:0] order_before;

  assign report_into_order = report_first && same_position;
  assign report_quantity_into_order = report_into_order && !same_entry;
  assign order_into_report = !report_first && same_position && order_moves;
  assign order_before = same_entry ? report_change[REJECT].quantity_before
                                   : order_change.quantity_before;

  // One sum per value: base, two terms and the constant.
  localparam int VALUE_ROWS = 2 * TERM_ROWS + 2;

  function automatic logic [VALUE_ROWS*W-1:0] value_rows(input logic [W-1:0] base,
                                                         input term_t first, input term_t second);
    logic [VALUE_ROWS-1:0][W-1:0] rows;
    rows[0] = base;
    rows[1] = first.rows[0];
    rows[2] = first.rows[1];
    rows[3] = second.rows[0];
    rows[4] = second.rows[1];
    rows[5] = first.constant + second.constant;
    return rows;
  endfunction

  // ORDER IMAGE
  term_t order_net_term;
  term_t order_net_negated;
  term_t order_buy_report;
  term_t order_buy_order;
  term_t order_sell_report;
  term_t order_sell_order;

  assign order_net_term = fill_term(report_change[REJECT], report_into_order, 1'b0);
  assign order_net_negated = fill_term(report_change[REJECT], report_into_order, 1'b1);
  assign order_buy_report = quantity_term(
      report_change[REJECT], report_change[REJECT].quantity_before, report_quantity_into_order, 1'b0
  );
  assign order_buy_order = quantity_term(order_change, order_before, order_moves, 1'b0);
  assign order_sell_report = quantity_term(
      report_change[REJECT], report_change[REJECT].quantity_before, report_quantity_into_order, 1'b1
  );
  assign order_sell_order = quantity_term(order_change, order_before, order_moves, 1'b1);

  // SUMS
  // Values of the three images, then the three compares of the order.
  localparam int VALUES = 9;
  localparam int CHECKS = 3;
  localparam int CHECK_ROWS = 2 * VALUE_ROWS + 1;

  logic [VALUES-1:0][VALUE_ROWS*W-1:0] value_sets;
  logic [VALUES-1:0][W-1:0] value_sums;
  logic [CHECKS-1:0][CHECK_ROWS*W-1:0] check_sets;
  logic [CHECKS-1:0][W-1:0] check_sums;

  always_comb begin
    logic [VALUE_ROWS*W-1:0] order_net_rows;
    logic [VALUE_ROWS*W-1:0] order_minus_net_rows;
    logic [VALUE_ROWS*W-1:0] order_buy_rows;
    logic [VALUE_ROWS*W-1:0] order_sell_rows;
    order_net_rows = value_rows(signed_widen(order_base.net), order_net_term, '0);
    order_minus_net_rows =
        value_rows(~signed_widen(order_base.net), order_net_negated, '{constant: W'(1), rows: '0});
    order_buy_rows = value_rows(W'(order_base.open_buy), order_buy_report, order_buy_order);
    order_sell_rows = value_rows(W'(order_base.open_sell), order_sell_report, order_sell_order);

    value_sets[0] = order_net_rows;
    value_sets[1] = order_buy_rows;
    value_sets[2] = order_sell_rows;
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      logic order_included;
      order_included = order_into_report && outcome == ACCEPT;
      value_sets[3+3*outcome] = value_rows(signed_widen(report_base.net),
                                           fill_term(report_change[outcome], 1'b1, 1'b0), '0);
      value_sets[4+3*outcome] = value_rows(
        W'(report_base.open_buy),
        quantity_term(
          order_change, order_change.quantity_before, order_included, 1'b0
        ),
        quantity_term(
          report_change[outcome], report_change[outcome].quantity_before, 1'b1, 1'b0)
      );
      value_sets[5+3*outcome] = value_rows(
        W'(report_base.open_sell),
        quantity_term(
          order_change, order_change.quantity_before, order_included, 1'b1
        ),
        quantity_term(
          report_change[outcome], report_change[outcome].quantity_before, 1'b1, 1'b1)
      );
    end

    // net + open buy - long limit - 1 >= 0 is over the long limit, open sell - net - short
    // limit - 1 >= 0 over the short limit, and open sell - net - 1 >= 0 a short sale.
    check_sets[0] = {~W'(long_limit), order_buy_rows, order_net_rows};
    check_sets[1] = {~W'(short_limit), order_minus_net_rows, order_sell_rows};
    check_sets[2] = {~W'(0), order_minus_net_rows, order_sell_rows};
  end

  for (genvar value = 0; value < VALUES; value++) begin : g_value
    logic [W-1:0] rows[VALUE_ROWS];

    always_comb begin
      for (int row = 0; row < VALUE_ROWS; row++) rows[row] = value_sets[value][row*W+:W];
    end

    erd_row_sum #(
        .ROWS (VALUE_ROWS),
        .WIDTH(W)
    ) u_sum (
        .rows(rows),
        .sum (value_sums[value])
    );
  end

  for (genvar check = 0; check < CHECKS; check++) begin : g_check
    logic [W-1:0] rows[CHECK_ROWS];

    always_comb begin
      for (int row = 0; row < CHECK_ROWS; row++) rows[row] = check_sets[check][row*W+:W];
    end

    erd_row_sum #(
        .ROWS (CHECK_ROWS),
        .WIDTH(W)
    ) u_sum (
        .rows(rows),
        .sum (check_sums[check])
    );
  end

  assign order_net = value_sums[0][POSITION_WIDTH-1:0];
  assign order_open_buy = value_sums[1][POSITION_WIDTH-1:0];
  assign order_open_sell = value_sums[2][POSITION_WIDTH-1:0];

  always_comb begin
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      report_net[outcome] = value_sums[3+3*outcome][POSITION_WIDTH-1:0];
      report_open_buy[outcome] = value_sums[4+3*outcome][POSITION_WIDTH-1:0];
      report_open_sell[outcome] = value_sums[5+3*outcome][POSITION_WIDTH-1:0];
    end
  end

  assign long_over      = !check_sums[0][W-1];
  assign short_over     = !check_sums[1][W-1];
  assign short_positive = !check_sums[2][W-1];

endmodule
