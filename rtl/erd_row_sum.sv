// Sum of several rows: Dadda compression to a pair, then one parallel-prefix add.
module erd_row_sum #(
    parameter int ROWS  = 4,
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] rows[ROWS],
    output logic [WIDTH-1:0] sum
);

  logic [WIDTH-1:0] pair_sum;
  logic [WIDTH-1:0] pair_carry;

  erd_dadda_tree #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_tree (
      .rows (rows),
      .sum  (pair_sum),
      .carry(pair_carry)
  );

  // The sum is modular, so the carry out is dropped.
  erd_prefix_add #(
      .WIDTH(WIDTH)
  ) u_add (
      .a        (pair_sum),
      .b        (pair_carry),
      .carry_in (1'b0),
      .sum      (sum),
      // verilator lint_off PINCONNECTEMPTY
      .carry_out()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
