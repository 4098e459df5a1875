// Synchronous first-word fall-through FIFO.
module erd_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    localparam int INDEX_WIDTH = $clog2(DEPTH),
    localparam int COUNT_WIDTH = INDEX_WIDTH + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   pop_valid,
    input  logic                   pop_ready,
    output logic [      WIDTH-1:0] pop_data,
    output logic [COUNT_WIDTH-1:0] fill_count,
    output logic [COUNT_WIDTH-1:0] free_count
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("erd_fifo needs a power-of-two DEPTH of at least 2");
  end

  localparam logic [COUNT_WIDTH-1:0] DEPTH_COUNT = COUNT_WIDTH'(DEPTH);

  // wrap-bit pointers
  // (High-Performance Superscalar CPU: Microarchitecture Analysis and Design, section 9.3)
  logic [INDEX_WIDTH:0] write_pointer_q;
  logic [INDEX_WIDTH:0] read_pointer_q;
  logic [INDEX_WIDTH-1:0] write_index;
  logic [INDEX_WIDTH-1:0] read_index;
  logic full;
  logic empty;
  logic push_fire;
  logic pop_fire;
  logic [DEPTH-1:0] entry_write;

  // Entries are a packed vector, so synthesis keeps them in flops even past the 4,096-bit limit that
  // the flow sets on inferred memories. The FIFOs of this design are small.
  logic [DEPTH-1:0][WIDTH-1:0] entry_q;

  // STATUS
  assign write_index = write_pointer_q[INDEX_WIDTH-1:0];
  assign read_index = read_pointer_q[INDEX_WIDTH-1:0];
  assign empty = write_pointer_q == read_pointer_q;
  assign full = write_index == read_index
      && write_pointer_q[INDEX_WIDTH] != read_pointer_q[INDEX_WIDTH];

  assign push_ready = !full;
  assign pop_valid = !empty;
  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;

  assign entry_write = push_fire ? DEPTH'(1'b1) << write_index : '0;

  assign fill_count = write_pointer_q - read_pointer_q;
  assign free_count = DEPTH_COUNT - fill_count;

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (push_fire) begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (pop_fire) begin
      read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (entry_write[entry]) entry_q[entry] <= push_data;
    end
  end

  assign pop_data = entry_q[read_index];

endmodule
