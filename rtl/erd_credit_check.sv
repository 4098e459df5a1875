// Open notional of the round's account images and the order's credit checks, from carry-save sums.
module erd_credit_check
  import erd_pkg::*;
#(
    localparam int OUTCOMES = 2
) (
    input logic [NOTIONAL_WIDTH-1:0] order_open,  // account of the order before the round
    input logic [NOTIONAL_WIDTH-1:0] order_executed,  // the same, after an earlier fill
    input logic [NOTIONAL_WIDTH-1:0] report_open,
    input logic [NOTIONAL_WIDTH-1:0] credit_limit,

    // RESERVATION CHANGES
    // verilator lint_off UNUSEDSIGNAL
    input reservation_t                order_change,
    input reservation_t [OUTCOMES-1:0] report_change,
    // verilator lint_on UNUSEDSIGNAL
    input release_t                    fill_release,

    // SHARING
    input logic order_moves,   // new order or replace
    input logic report_first,
    input logic same_account,
    input logic same_entry,    // the order acts on the entry the report came first on

    // NOTIONAL AFTER, with the released term taken as f x U (low) or as its floor (high)
    output logic [NOTIONAL_WIDTH-1:0]                     order_open_low,
    output logic [NOTIONAL_WIDTH-1:0]                     order_open_high,
    output logic [      OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_low,
    output logic [      OUTCOMES-1:0][NOTIONAL_WIDTH-1:0] report_open_high,
    output logic                                          order_floor_wins,
    output logic [      OUTCOMES-1:0]                     report_floor_wins,

    // CHECKS, taken in both forms
    output logic [1:0] credit_over_limit,
    output logic [1:0] credit_overflow
);

  localparam int W = NOTIONAL_SUM_WIDTH;
  localparam int TERM_ROWS = 4;  // base or floor, inverted before, inverted release pair
  localparam int OPEN_ROWS = 2 * TERM_ROWS + 2;  // open, two terms, constant
  localparam int CHECK_ROWS = OPEN_ROWS + 2;  // executed, negated limit
  localparam int COMPARE_ROWS = 4;
  localparam logic [W-1:0] MINUS_RANGE = -(W'(1) << NOTIONAL_WIDTH);

  localparam int REJECT = 0;
  localparam int ACCEPT = 1;

  function automatic logic [W-1:0] widen(input logic [NOTIONAL_WIDTH-1:0] value);
    return W'(value);
  endfunction

  // TERM ROWS
  // after - before, where after is base less f x U, or the floor in the high form. The inverted
  // rows are -x-1, and the constant puts the ones back.
  typedef struct packed {
    logic [W-1:0] constant;
    logic [TERM_ROWS-1:0][W-1:0] rows;
  } term_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic term_t term(input reservation_t change, input logic [NOTIONAL_WIDTH-1:0] prior,
                                 input logic included, input logic high);
    term_t result;
    logic  use_floor;
    result = '0;
    use_floor = high && change.notional_floored;
    if (included && change.applies) begin
      result.rows[0]  = widen(use_floor ? change.notional_floor : change.notional_base);
      result.rows[1]  = ~widen(prior);
      result.constant = W'(1);
      if (change.notional_release && !use_floor) begin
        result.rows[2]  = ~fill_release.sum;
        result.rows[3]  = ~fill_release.carry;
        result.constant = W'(3);
      end
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // INCLUDED TERMS
  // Report first: the order's image holds the report's change unless both act on one entry, where
  // the order's change runs from the report's starting point. Order first: the report's accept
  // outcome holds the order's change.
  logic report_into_order;
  logic order_into_report;
  logic [NOTIONAL_WIDTH-1:0] order_before;

  assign report_into_order = report_first && same_account && !same_entry;
  assign order_into_report = !report_first && same_account && order_moves;
  assign order_before = same_entry ? report_change[REJECT].notional_before
                                   : order_change.notional_before;

  function automatic logic [OPEN_ROWS*W-1:0] open_rows(input logic [NOTIONAL_WIDTH-1:0] open,
                                                       input term_t first, input term_t second);
    logic [OPEN_ROWS-1:0][W-1:0] rows;
    rows[0] = widen(open);
    rows[TERM_ROWS:1] = first.rows;
    rows[2*TERM_ROWS:TERM_ROWS+1] = second.rows;
    rows[OPEN_ROWS-1] = first.constant + second.constant;
    return rows;
  endfunction

  logic [1:0][OPEN_ROWS*W-1:0] order_rows;
  logic [OUTCOMES-1:0][1:0][OPEN_ROWS*W-1:0] report_rows;

  always_comb begin
    for (int form = 0; form < 2; form++) begin
      order_rows[form] = open_rows(
        order_open,
        term(
          report_change[REJECT], report_change[REJECT].notional_before, report_into_order, 1'(form)
        ),
        term(
          order_change, order_before, order_moves, 1'(form))
      );
      for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
        report_rows[outcome][form] = open_rows(
          report_open,
          term(
            order_change, order_change.notional_before, order_into_report && outcome == ACCEPT, 1'b0
          ),
          term(
            report_change[outcome], report_change[outcome].notional_before, 1'b1, 1'(form))
        );
      end
    end
  end

  // SUM OF ROWS
  function automatic logic [W-1:0] row_at(input logic [OPEN_ROWS*W-1:0] rows, input int row);
    return rows[row*W+:W];
  endfunction

  // OPEN NOTIONAL AFTER
  logic [1:0][W-1:0] order_sum;
  logic [OUTCOMES-1:0][1:0][W-1:0] report_sum;

  for (genvar form = 0; form < 2; form++) begin : g_form
    logic [W-1:0] order_tree_rows  [OPEN_ROWS];
    logic [W-1:0] order_tree_sum;
    logic [W-1:0] order_tree_carry;

    always_comb begin
      for (int row = 0; row < OPEN_ROWS; row++)
      order_tree_rows[row] = row_at(order_rows[form], row);
    end

    erd_dadda_tree #(
        .ROWS (OPEN_ROWS),
        .WIDTH(W)
    ) u_order_tree (
        .rows (order_tree_rows),
        .sum  (order_tree_sum),
        .carry(order_tree_carry)
    );

    erd_prefix_add #(
        .WIDTH(W)
    ) u_order_sum (
        .a        (order_tree_sum),
        .b        (order_tree_carry),
        .carry_in (1'b0),
        .sum      (order_sum[form]),
        // verilator lint_off PINCONNECTEMPTY
        .carry_out()
        // verilator lint_on PINCONNECTEMPTY
    );

    for (genvar outcome = 0; outcome < OUTCOMES; outcome++) begin : g_outcome
      logic [W-1:0] report_tree_rows  [OPEN_ROWS];
      logic [W-1:0] report_tree_sum;
      logic [W-1:0] report_tree_carry;

      always_comb begin
        for (int row = 0; row < OPEN_ROWS; row++) begin
          report_tree_rows[row] = row_at(report_rows[outcome][form], row);
        end
      end

      erd_dadda_tree #(
          .ROWS (OPEN_ROWS),
          .WIDTH(W)
      ) u_report_tree (
          .rows (report_tree_rows),
          .sum  (report_tree_sum),
          .carry(report_tree_carry)
      );

      erd_prefix_add #(
          .WIDTH(W)
      ) u_report_sum (
          .a        (report_tree_sum),
          .b        (report_tree_carry),
          .carry_in (1'b0),
          .sum      (report_sum[outcome][form]),
          // verilator lint_off PINCONNECTEMPTY
          .carry_out()
          // verilator lint_on PINCONNECTEMPTY
      );
    end

    // CREDIT CHECKS
    // open + executed + changes - limit - 1 >= 0 means over the limit, and open + executed +
    // changes - 2^96 >= 0 means the sum leaves 96 bits.
    logic [W-1:0] limit_rows[CHECK_ROWS];
    logic [W-1:0] range_rows[CHECK_ROWS];
    logic [W-1:0] limit_tree_sum;
    logic [W-1:0] limit_tree_carry;
    logic [W-1:0] range_tree_sum;
    logic [W-1:0] range_tree_carry;
    logic [W-1:0] limit_sum;
    logic [W-1:0] range_sum;

    always_comb begin
      for (int row = 0; row < OPEN_ROWS; row++) begin
        limit_rows[row] = row_at(order_rows[form], row);
        range_rows[row] = row_at(order_rows[form], row);
      end
      limit_rows[OPEN_ROWS]   = widen(order_executed);
      limit_rows[OPEN_ROWS+1] = ~widen(credit_limit);
      range_rows[OPEN_ROWS]   = widen(order_executed);
      range_rows[OPEN_ROWS+1] = MINUS_RANGE;
    end

    erd_dadda_tree #(
        .ROWS (CHECK_ROWS),
        .WIDTH(W)
    ) u_limit_tree (
        .rows (limit_rows),
        .sum  (limit_tree_sum),
        .carry(limit_tree_carry)
    );

    erd_prefix_add #(
        .WIDTH(W)
    ) u_limit_sign (
        .a        (limit_tree_sum),
        .b        (limit_tree_carry),
        .carry_in (1'b0),
        .sum      (limit_sum),
        // verilator lint_off PINCONNECTEMPTY
        .carry_out()
        // verilator lint_on PINCONNECTEMPTY
    );

    erd_dadda_tree #(
        .ROWS (CHECK_ROWS),
        .WIDTH(W)
    ) u_range_tree (
        .rows (range_rows),
        .sum  (range_tree_sum),
        .carry(range_tree_carry)
    );

    erd_prefix_add #(
        .WIDTH(W)
    ) u_range_sign (
        .a        (range_tree_sum),
        .b        (range_tree_carry),
        .carry_in (1'b0),
        .sum      (range_sum),
        // verilator lint_off PINCONNECTEMPTY
        .carry_out()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign credit_over_limit[form] = !limit_sum[W-1];
    assign credit_overflow[form]   = !range_sum[W-1];
  end

  always_comb begin
    order_open_low  = order_sum[0][NOTIONAL_WIDTH-1:0];
    order_open_high = order_sum[1][NOTIONAL_WIDTH-1:0];
    for (int outcome = 0; outcome < OUTCOMES; outcome++) begin
      report_open_low[outcome]  = report_sum[outcome][0][NOTIONAL_WIDTH-1:0];
      report_open_high[outcome] = report_sum[outcome][1][NOTIONAL_WIDTH-1:0];
    end
  end

  // FLOOR COMPARES
  // floor - base + f x U - 1 >= 0 means the floor is above the released notional.
  reservation_t [OUTCOMES:0] compared;
  logic [OUTCOMES:0] floor_wins;

  assign compared = {report_change[ACCEPT], report_change[REJECT], order_change};

  for (genvar index = 0; index <= OUTCOMES; index++) begin : g_compare
    logic [W-1:0] rows[COMPARE_ROWS];
    logic [W-1:0] tree_sum;
    logic [W-1:0] tree_carry;
    logic [W-1:0] difference;

    assign rows[0] = widen(compared[index].notional_floor);
    assign rows[1] = ~widen(compared[index].notional_base);
    assign rows[2] = fill_release.sum;
    assign rows[3] = fill_release.carry;

    erd_dadda_tree #(
        .ROWS (COMPARE_ROWS),
        .WIDTH(W)
    ) u_tree (
        .rows (rows),
        .sum  (tree_sum),
        .carry(tree_carry)
    );

    erd_prefix_add #(
        .WIDTH(W)
    ) u_sign (
        .a        (tree_sum),
        .b        (tree_carry),
        .carry_in (1'b0),
        .sum      (difference),
        // verilator lint_off PINCONNECTEMPTY
        .carry_out()
        // verilator lint_on PINCONNECTEMPTY
    );

    assign floor_wins[index] = !difference[W-1];
  end

  assign order_floor_wins  = floor_wins[0];
  assign report_floor_wins = floor_wins[OUTCOMES:1];

endmodule
