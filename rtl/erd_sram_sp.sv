// Single-port synchronous RAM in flops or ASAP7 fakeram macros.
module erd_sram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ram_enable,
    input  logic                  ram_write,
    input  logic [ADDR_WIDTH-1:0] ram_address,
    input  logic [     WIDTH-1:0] ram_write_data,
    output logic [     WIDTH-1:0] ram_read_data
);

  localparam int FLOP_MAX_BITS = 4096;  // largest array the flow keeps in flops

  // MACRO SHAPES
  localparam int WIDE_DEPTH = 256;
  localparam int WIDE_WIDTH = 256;
  localparam int NARROW_DEPTH = 2048;
  localparam int NARROW_WIDTH = 39;
  localparam int WIDE_COUNT =
      ((DEPTH + WIDE_DEPTH - 1) / WIDE_DEPTH) * ((WIDTH + WIDE_WIDTH - 1) / WIDE_WIDTH);
  localparam int NARROW_COUNT =
      ((DEPTH + NARROW_DEPTH - 1) / NARROW_DEPTH) * ((WIDTH + NARROW_WIDTH - 1) / NARROW_WIDTH);

  // Both macros store about the same bits per unit area, so the 2048x39 shape is used only when it
  // needs at most three quarters as many macros. Narrow deep arrays gain most (4,096 x 104 takes
  // 6 macros instead of 16).
  localparam bit USE_NARROW = 4 * NARROW_COUNT <= 3 * WIDE_COUNT;

  localparam int TILE_DEPTH = USE_NARROW ? NARROW_DEPTH : WIDE_DEPTH;
  localparam int TILE_WIDTH = USE_NARROW ? NARROW_WIDTH : WIDE_WIDTH;
  localparam int TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam int ROW_TILES = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLUMN_TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int PADDED_WIDTH = COLUMN_TILES * TILE_WIDTH;

  if (DEPTH < 2 || WIDTH < 1) begin : g_bad_size
    $error("erd_sram_sp needs DEPTH >= 2 and WIDTH >= 1");
  end

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] memory_q    [DEPTH];
    logic [WIDTH-1:0] read_data_q;
    logic             ram_read;

    assign ram_read = ram_enable && !ram_write;

    always_ff @(posedge clk) begin
      if (ram_enable && ram_write) memory_q[ram_address] <= ram_write_data;
    end

    always_ff @(posedge clk) begin
      if (ram_read) read_data_q <= memory_q[ram_address];
    end

    assign ram_read_data = read_data_q;

  end else begin : g_macros

    logic [      ROW_TILES-1:0]                   tile_enable;
    logic [TILE_ADDR_WIDTH-1:0]                   tile_address;
    logic [   PADDED_WIDTH-1:0]                   tile_write_data;
    logic [      ROW_TILES-1:0][PADDED_WIDTH-1:0] tile_read_data;
    // verilator lint_off UNUSEDSIGNAL  // pad bits of the last tile are never read
    logic [   PADDED_WIDTH-1:0]                   selected_read_data;
    // verilator lint_on UNUSEDSIGNAL

    // pad bits tied to zero
    always_comb begin
      tile_write_data = '0;
      tile_write_data[WIDTH-1:0] = ram_write_data;
    end

    // DEPTH SELECT
    if (ROW_TILES > 1) begin : g_row_select
      logic [ROW_TILES-1:0] read_select_q;  // one-hot, owner of rd_out
      logic                 ram_read;

      assign ram_read = ram_enable && !ram_write;

      assign tile_address = ram_address[TILE_ADDR_WIDTH-1:0];

      // An address past DEPTH enables no tile.
      assign tile_enable = ram_enable ?
          ROW_TILES'(1'b1) << ram_address[ADDR_WIDTH-1:TILE_ADDR_WIDTH] : '0;

      // The select is not reset because read data has no meaning before the first read.
      always_ff @(posedge clk) begin
        if (ram_read) read_select_q <= tile_enable;
      end

      always_comb begin
        selected_read_data = '0;
        for (int row = 0; row < ROW_TILES; row++) begin
          selected_read_data |= tile_read_data[row] & {PADDED_WIDTH{read_select_q[row]}};
        end
      end

    end else begin : g_single_row
      always_comb begin
        tile_address = '0;
        tile_address[ADDR_WIDTH-1:0] = ram_address;
      end
      assign tile_enable = ram_enable;
      assign selected_read_data = tile_read_data[0];
    end

    // TILES
    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        if (USE_NARROW) begin : g_narrow
          fakeram7_2048x39 u_ram (
              .rd_out (tile_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(tile_address),
              .we_in  (ram_write),
              .wd_in  (tile_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .clk    (clk),
              .ce_in  (tile_enable[row])
          );
        end else begin : g_wide
          fakeram7_256x256 u_ram (
              .rd_out (tile_read_data[row][column*TILE_WIDTH+:TILE_WIDTH]),
              .addr_in(tile_address),
              .we_in  (ram_write),
              .wd_in  (tile_write_data[column*TILE_WIDTH+:TILE_WIDTH]),
              .clk    (clk),
              .ce_in  (tile_enable[row])
          );
        end
      end
    end

    assign ram_read_data = selected_read_data[WIDTH-1:0];

  end

endmodule
