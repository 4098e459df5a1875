// Single-port synchronous RAM in flops or ASAP7 fakeram macros, with a registered request stage.
module erd_sram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    // Four macro pins of 5 fF use under half of the 46 fF an x1 flop may drive, the rest is wire.
    parameter int GROUP_MACROS = 4,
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

  // The row select is kept once per 32 read data bits so that no select flop drives more gates.
  localparam int SELECT_BITS = 32;
  localparam int SELECT_SLICES = (WIDTH + SELECT_BITS - 1) / SELECT_BITS;

  if (DEPTH < 2 || WIDTH < 1 || GROUP_MACROS < 1) begin : g_bad_size
    $error("erd_sram_sp needs DEPTH >= 2, WIDTH >= 1 and GROUP_MACROS >= 1");
  end

  // The request stage has no reset. Its enable reloads in every cycle, so it follows the owner's
  // reset one clock later, and the owners clear every array after reset anyway.
  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // REQUEST STAGE
    logic                  enable_q;
    logic                  write_q;
    logic [ADDR_WIDTH-1:0] address_q;
    logic [     WIDTH-1:0] write_data_q;

    always_ff @(posedge clk) begin
      enable_q <= ram_enable;
      if (ram_enable) begin
        write_q   <= ram_write;
        address_q <= ram_address;
      end
      if (ram_enable && ram_write) write_data_q <= ram_write_data;
    end

    // FLOP ARRAY
    logic [WIDTH-1:0] memory_q    [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (enable_q && write_q) memory_q[address_q] <= write_data_q;
    end

    always_ff @(posedge clk) begin
      if (enable_q && !write_q) read_data_q <= memory_q[address_q];
    end

    assign ram_read_data = read_data_q;

  end else begin : g_macros

    localparam int ROW_WIDTH = ROW_TILES > 1 ? $clog2(ROW_TILES) : 1;

    // REQUEST COPIES
    // A write data bit reaches the macros of its column, a chip enable those of its row, and the
    // address and write enable reach every macro. Each is copied once per block of at most
    // GROUP_MACROS of those macros.
    localparam int TILES = ROW_TILES * COLUMN_TILES;
    localparam int DATA_COPIES = (ROW_TILES + GROUP_MACROS - 1) / GROUP_MACROS;
    localparam int ENABLE_COPIES = (COLUMN_TILES + GROUP_MACROS - 1) / GROUP_MACROS;  // per row
    localparam int CONTROL_COPIES = (TILES + GROUP_MACROS - 1) / GROUP_MACROS;  // in row order

    logic [ROW_WIDTH-1:0] request_row;
    logic [ROW_TILES-1:0][ENABLE_COPIES-1:0] enable_q;
    logic [CONTROL_COPIES-1:0] write_q;
    logic [CONTROL_COPIES-1:0][TILE_ADDR_WIDTH-1:0] address_q;
    logic [DATA_COPIES-1:0][WIDTH-1:0] write_data_q;
    logic [DATA_COPIES-1:0][PADDED_WIDTH-1:0] tile_write_data;  // pad bits tied to zero
    // verilator lint_off UNUSEDSIGNAL
    logic [ROW_TILES-1:0][PADDED_WIDTH-1:0] tile_read_data;  // pad bits of the last tile unread
    // verilator lint_on UNUSEDSIGNAL
    logic [ROW_TILES-1:0] read_row_q;
    logic read_q;

    if (ROW_TILES > 1) begin : g_row_index
      assign request_row = ram_address[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_one_row
      assign request_row = '0;
    end

    // Every copy has a process of its own and is kept. Synthesis otherwise merges equal registers,
    // and it narrows a register whose bits all load the same value even when it is kept.
    for (genvar row = 0; row < ROW_TILES; row++) begin : g_enable_row
      for (genvar copy = 0; copy < ENABLE_COPIES; copy++) begin : g_enable_copy
        (* keep *)
        always_ff @(posedge clk) begin
          enable_q[row][copy] <= ram_enable && request_row == ROW_WIDTH'(row);
        end
      end
    end

    for (genvar copy = 0; copy < CONTROL_COPIES; copy++) begin : g_control_copy
      (* keep *)
      always_ff @(posedge clk) begin
        if (ram_enable) begin
          write_q[copy]   <= ram_write;
          address_q[copy] <= TILE_ADDR_WIDTH'(ram_address);
        end
      end
    end

    for (genvar copy = 0; copy < DATA_COPIES; copy++) begin : g_data_copy
      (* keep *)
      always_ff @(posedge clk) begin
        if (ram_enable && ram_write) write_data_q[copy] <= ram_write_data;
      end

      assign tile_write_data[copy] = PADDED_WIDTH'(write_data_q[copy]);
    end

    // READ ROW
    // An address past DEPTH enables no tile and reads as zero.
    always_ff @(posedge clk) begin
      read_q <= ram_enable && !ram_write;
      for (int row = 0; row < ROW_TILES; row++) begin
        read_row_q[row] <= ram_enable && !ram_write && request_row == ROW_WIDTH'(row);
      end
    end

    // TILES
    for (genvar row = 0; row < ROW_TILES; row++) begin : g_row
      localparam int DATA_COPY = row / GROUP_MACROS;

      for (genvar column = 0; column < COLUMN_TILES; column++) begin : g_column
        localparam int FIRST_BIT = column * TILE_WIDTH;
        localparam int ENABLE_COPY = column / GROUP_MACROS;
        localparam int CONTROL_COPY = (row * COLUMN_TILES + column) / GROUP_MACROS;

        logic [TILE_WIDTH-1:0] tile_data;

        assign tile_read_data[row][FIRST_BIT+:TILE_WIDTH] = tile_data;

        if (USE_NARROW) begin : g_narrow
          fakeram7_2048x39 u_ram (
              .rd_out (tile_data),
              .addr_in(address_q[CONTROL_COPY]),
              .we_in  (write_q[CONTROL_COPY]),
              .wd_in  (tile_write_data[DATA_COPY][FIRST_BIT+:TILE_WIDTH]),
              .clk    (clk),
              .ce_in  (enable_q[row][ENABLE_COPY])
          );
        end else begin : g_wide
          fakeram7_256x256 u_ram (
              .rd_out (tile_data),
              .addr_in(address_q[CONTROL_COPY]),
              .we_in  (write_q[CONTROL_COPY]),
              .wd_in  (tile_write_data[DATA_COPY][FIRST_BIT+:TILE_WIDTH]),
              .clk    (clk),
              .ce_in  (enable_q[row][ENABLE_COPY])
          );
        end
      end
    end

    // ROW SELECT
    // Loaded when a read reaches the tiles, so it names the row whose output is read next cycle.
    // It is not reset because read data has no meaning before the first read. The slices are kept
    // apart in synthesis like the request copies.
    logic [SELECT_SLICES-1:0][ROW_TILES-1:0] select_q;

    (* keep *)
    always_ff @(posedge clk) begin
      if (read_q) begin
        for (int slice = 0; slice < SELECT_SLICES; slice++) select_q[slice] <= read_row_q;
      end
    end

    for (genvar slice = 0; slice < SELECT_SLICES; slice++) begin : g_slice
      localparam int FIRST_BIT = slice * SELECT_BITS;
      localparam int BITS = WIDTH - FIRST_BIT < SELECT_BITS ? WIDTH - FIRST_BIT : SELECT_BITS;

      logic [BITS-1:0] slice_data;

      always_comb begin
        slice_data = '0;
        for (int row = 0; row < ROW_TILES; row++) begin
          slice_data |= tile_read_data[row][FIRST_BIT+:BITS] & {BITS{select_q[slice][row]}};
        end
      end

      assign ram_read_data[FIRST_BIT+:BITS] = slice_data;
    end

  end

endmodule
