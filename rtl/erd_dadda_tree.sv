// Carry-save compression of many rows to a sum and carry pair.
module erd_dadda_tree #(
    parameter int ROWS  = 13,
    parameter int WIDTH = 96
) (
    input  logic [WIDTH-1:0] rows [ROWS],
    output logic [WIDTH-1:0] sum,
    output logic [WIDTH-1:0] carry
);

  // Largest height of the sequence 2, 3, 4, 6, 9, 13, 19, 28, ... below the given height
  function automatic int dadda_target(int height);
    int target = 2;
    while (target + target / 2 < height) target = target + target / 2;
    return target;
  endfunction

  function automatic int level_count(int height);
    int levels = 0;
    while (height > 2) begin
      height = dadda_target(height);
      levels++;
    end
    return levels;
  endfunction

  function automatic int height_after(int levels);
    int height = ROWS;
    for (int level = 0; level < levels; level++) height = dadda_target(height);
    return height;
  endfunction

  localparam int LEVELS = level_count(ROWS);

  if (WIDTH < 2) begin : g_width_check
    $error("erd_dadda_tree needs WIDTH of at least 2");
  end

  // LEVEL 0 IS THE INPUT
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int HEIGHT = height_after(level);

    logic [WIDTH-1:0] stack[HEIGHT];

    if (level == 0) begin : g_input
      assign stack = rows;
    end else begin : g_compress
      localparam int ABOVE = height_after(level - 1);
      localparam int ADDERS = ABOVE - HEIGHT;
      localparam int PASSED = ABOVE - 3 * ADDERS;

      // Untouched rows move to the front so the next level takes them first.
      for (genvar row = 0; row < PASSED; row++) begin : g_pass
        assign stack[row] = g_level[level-1].stack[3*ADDERS+row];
      end

      // 3:2 COMPRESSORS
      for (genvar adder = 0; adder < ADDERS; adder++) begin : g_adder
        logic [WIDTH-1:0] x;
        logic [WIDTH-1:0] y;
        logic [WIDTH-1:0] z;

        assign x = g_level[level-1].stack[3*adder];
        assign y = g_level[level-1].stack[3*adder+1];
        assign z = g_level[level-1].stack[3*adder+2];
        assign stack[PASSED+2*adder] = x ^ y ^ z;
        assign stack[PASSED+2*adder+1] = {
          (x[WIDTH-2:0] & y[WIDTH-2:0]) | (x[WIDTH-2:0] & z[WIDTH-2:0]) | (y[WIDTH-2:0] & z[WIDTH-2:0]),
          1'b0
        };
      end
    end
  end

  // OUTPUT PAIR
  assign sum = g_level[LEVELS].stack[0];
  if (ROWS == 1) begin : g_single
    assign carry = '0;
  end else begin : g_pair
    assign carry = g_level[LEVELS].stack[1];
  end

endmodule
