// Kogge-Stone parallel-prefix adder.
module erd_prefix_add #(
    parameter int WIDTH = 96
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int LEVELS = $clog2(WIDTH);

  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] base_generate;
  logic [WIDTH-1:0] group_generate;  // carry out of bits [i:0], carry in included

  if (WIDTH < 2) begin : g_width_check
    $error("erd_prefix_add needs WIDTH of at least 2");
  end

  // BIT GENERATE AND PROPAGATE
  // The carry in is merged into bit 0, so every group generate reaches down to it.
  assign half_sum = a ^ b;
  assign base_generate = {a[WIDTH-1:1] & b[WIDTH-1:1], (a[0] & b[0]) | (half_sum[0] & carry_in)};

  // PREFIX LEVELS
  // Propagate terms are kept only for bits whose group has not yet reached bit 0.
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << (level - 1);

    logic [WIDTH-1:0] generate_in;
    logic [WIDTH-1:SPAN] propagate_in;
    logic [WIDTH-1:0] generate_out;

    if (level == 1) begin : g_from_bits
      assign generate_in  = base_generate;
      assign propagate_in = half_sum[WIDTH-1:SPAN];
    end else begin : g_from_level
      assign generate_in  = g_level[level-1].generate_out;
      assign propagate_in = g_level[level-1].g_propagate.propagate_out;
    end

    assign generate_out[SPAN-1:0] = generate_in[SPAN-1:0];
    assign generate_out[WIDTH-1:SPAN] = generate_in[WIDTH-1:SPAN]
                                      | (propagate_in & generate_in[WIDTH-1-SPAN:0]);

    if (2 * SPAN < WIDTH) begin : g_propagate
      logic [WIDTH-1:2*SPAN] propagate_out;

      assign propagate_out = propagate_in[WIDTH-1:2*SPAN] & propagate_in[WIDTH-1-SPAN:SPAN];
    end
  end

  assign group_generate = g_level[LEVELS].generate_out;

  // SUM
  assign sum = half_sum ^ {group_generate[WIDTH-2:0], carry_in};
  assign carry_out = group_generate[WIDTH-1];

endmodule
