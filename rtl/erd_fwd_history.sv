// Ring of the most recent applied table writes, searched by index and way.
module erd_fwd_history
  import erd_pkg::*;
#(
    parameter int INDEX_WIDTH = OPEN_SET_WIDTH,
    parameter int ROW_WIDTH = ORDER_ENTRY_WIDTH,
    parameter int WAYS_USED = WAYS,
    parameter int DEPTH = HISTORY_DEPTH,
    localparam int SLOT_WIDTH = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // PUSH
    input  logic                   push_valid,
    input  logic [INDEX_WIDTH-1:0] push_index,
    input  logic [  WAY_WIDTH-1:0] push_way,
    input  logic [  ROW_WIDTH-1:0] push_row,
    output logic [   SLOT_WIDTH:0] push_slot,

    // LOOKUP, two cycles
    input  logic [INDEX_WIDTH-1:0]                lookup_index,
    output logic [  WAYS_USED-1:0]                lookup_hit,
    output logic [  WAYS_USED-1:0][ROW_WIDTH-1:0] lookup_row,

    // SUPERSEDED QUERY
    input  logic [SLOT_WIDTH:0] query_slot,
    output logic                query_superseded
);

  if (DEPTH < 2 || (1 << SLOT_WIDTH) != DEPTH) begin : g_depth_check
    $error("erd_fwd_history needs a power-of-two DEPTH of at least 2");
  end

  if (WAYS_USED < 1 || WAYS_USED > WAYS) begin : g_ways_check
    $error("erd_fwd_history needs WAYS_USED between 1 and WAYS");
  end

  // RING
  logic [SLOT_WIDTH:0] write_pointer_q;
  logic [DEPTH-1:0] entry_valid_q;
  logic [INDEX_WIDTH-1:0] entry_index_q[DEPTH];
  logic [WAY_WIDTH-1:0] entry_way_q[DEPTH];
  logic [ROW_WIDTH-1:0] entry_row_q[DEPTH];
  logic [SLOT_WIDTH-1:0] write_slot;

  assign write_slot = write_pointer_q[SLOT_WIDTH-1:0];
  assign push_slot  = write_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      entry_valid_q   <= '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        entry_index_q[slot] <= '0;
        entry_way_q[slot]   <= '0;
      end
    end else if (push_valid) begin
      write_pointer_q           <= write_pointer_q + 1'b1;
      entry_valid_q[write_slot] <= 1'b1;
      entry_index_q[write_slot] <= push_index;
      entry_way_q[write_slot]   <= push_way;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) entry_row_q[write_slot] <= push_row;
  end

  // ENTRY AGE
  // Age 1 is the newest entry and age DEPTH the slot the next push overwrites.
  logic [SLOT_WIDTH:0] entry_age[DEPTH];

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      entry_age[slot] = {1'b0, write_slot - SLOT_WIDTH'(slot) - 1'b1} + 1'b1;
    end
  end

  // LOOKUP STAGE 1: compare and pick the youngest per way
  logic [WAYS_USED-1:0] select_hit;
  logic [WAYS_USED-1:0][SLOT_WIDTH-1:0] select_slot;
  logic [WAYS_USED-1:0] select_evicted;
  logic [WAYS_USED-1:0] select_hit_q;
  logic [WAYS_USED-1:0][SLOT_WIDTH-1:0] select_slot_q;
  logic [WAYS_USED-1:0] select_evicted_q;

  always_comb begin
    select_hit  = '0;
    select_slot = '0;
    for (int way = 0; way < WAYS_USED; way++) begin
      for (int age = DEPTH; age >= 1; age--) begin
        if (entry_valid_q[write_slot-SLOT_WIDTH'(age)]
            && entry_index_q[write_slot-SLOT_WIDTH'(age)] == lookup_index
            && entry_way_q[write_slot-SLOT_WIDTH'(age)] == WAY_WIDTH'(way)) begin
          select_hit[way]  = 1'b1;
          select_slot[way] = write_slot - SLOT_WIDTH'(age);
        end
      end
    end
  end

  // A push at the end of this cycle overwrites the oldest entry, which may be the one picked.
  always_comb begin
    for (int way = 0; way < WAYS_USED; way++) begin
      select_evicted[way] = push_valid && select_slot[way] == write_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_hit_q     <= '0;
      select_slot_q    <= '0;
      select_evicted_q <= '0;
    end else begin
      select_hit_q     <= select_hit;
      select_slot_q    <= select_slot;
      select_evicted_q <= select_evicted;
    end
  end

  // EVICTED ROW
  logic [ROW_WIDTH-1:0] evicted_row_q;

  always_ff @(posedge clk) begin
    if (push_valid) evicted_row_q <= entry_row_q[write_slot];
  end

  // LOOKUP STAGE 2: row select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_hit <= '0;
    else lookup_hit <= select_hit_q;
  end

  for (genvar way = 0; way < WAYS_USED; way++) begin : g_way
    logic [ROW_WIDTH-1:0] selected_row;

    assign selected_row = select_evicted_q[way] ? evicted_row_q : entry_row_q[select_slot_q[way]];

    always_ff @(posedge clk) begin
      if (select_hit_q[way]) lookup_row[way] <= selected_row;
    end
  end

  // SUPERSEDED QUERY
  // The queried entry must still be in the ring, so at most DEPTH pushes old.
  logic [  SLOT_WIDTH:0] query_age;
  logic [SLOT_WIDTH-1:0] query_slot_low;

  assign query_age = write_pointer_q - query_slot;
  assign query_slot_low = query_slot[SLOT_WIDTH-1:0];

  always_comb begin
    query_superseded = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (entry_valid_q[slot] && entry_age[slot] < query_age
          && entry_index_q[slot] == entry_index_q[query_slot_low]
          && entry_way_q[slot] == entry_way_q[query_slot_low]) begin
        query_superseded = 1'b1;
      end
    end
  end

endmodule
