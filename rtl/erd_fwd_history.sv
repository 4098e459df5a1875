// Ring of the most recent final images of a state table, searched by index and way.
module erd_fwd_history
  import erd_pkg::*;
#(
    parameter int INDEX_WIDTH = OPEN_SET_WIDTH,
    parameter int ROW_WIDTH = ORDER_ENTRY_WIDTH,
    parameter int WAYS_USED = WAYS,
    parameter int DEPTH = HISTORY_DEPTH,
    parameter int PORTS = 2,
    localparam int SLOT_WIDTH = $clog2(DEPTH),
    localparam int WAY_SELECT_WIDTH = WAYS_USED > 1 ? $clog2(WAYS_USED) : 1
) (
    input logic clk,
    input logic rst_n,

    // PUSH
    // Port 0 is older than port 1 when both push in one cycle.
    input logic [PORTS-1:0]                       push_valid,
    input logic [PORTS-1:0][     INDEX_WIDTH-1:0] push_index,
    input logic [PORTS-1:0][WAY_SELECT_WIDTH-1:0] push_way,
    input logic [PORTS-1:0][       ROW_WIDTH-1:0] push_row,

    // LOOKUP
    // Sees every push of earlier cycles, none of this one.
    input  logic [PORTS-1:0][INDEX_WIDTH-1:0]                lookup_index,
    output logic [PORTS-1:0][  WAYS_USED-1:0]                lookup_hit,
    output logic [PORTS-1:0][  WAYS_USED-1:0][ROW_WIDTH-1:0] lookup_row
);

  if (DEPTH < PORTS || (1 << SLOT_WIDTH) != DEPTH) begin : g_depth_check
    $error("erd_fwd_history needs a power-of-two DEPTH of at least PORTS");
  end

  if (PORTS != 2) begin : g_ports_check
    $error("erd_fwd_history pushes from exactly two ports");
  end

  // RING
  logic [SLOT_WIDTH-1:0] write_slot_q;
  logic [DEPTH-1:0] entry_valid_q;
  logic [INDEX_WIDTH-1:0] entry_index_q[DEPTH];
  logic [WAY_SELECT_WIDTH-1:0] entry_way_q[DEPTH];
  logic [ROW_WIDTH-1:0] entry_row_q[DEPTH];

  // Port 1 takes the slot after port 0 only when port 0 pushes too.
  logic [PORTS-1:0][SLOT_WIDTH-1:0] port_slot;
  logic [SLOT_WIDTH-1:0] write_slot_d;

  assign port_slot[0] = write_slot_q;
  assign port_slot[1] = write_slot_q + SLOT_WIDTH'(push_valid[0]);
  assign write_slot_d = write_slot_q + SLOT_WIDTH'(push_valid[0]) + SLOT_WIDTH'(push_valid[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q  <= '0;
      entry_valid_q <= '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        entry_index_q[slot] <= '0;
        entry_way_q[slot]   <= '0;
      end
    end else begin
      write_slot_q <= write_slot_d;
      for (int port = 0; port < PORTS; port++) begin
        if (push_valid[port]) begin
          entry_valid_q[port_slot[port]] <= 1'b1;
          entry_index_q[port_slot[port]] <= push_index[port];
          entry_way_q[port_slot[port]]   <= push_way[port];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (push_valid[port]) entry_row_q[port_slot[port]] <= push_row[port];
    end
  end

  // LOOKUP
  // Store-to-load forwarding (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 8.3): each way takes the youngest matching entry, so the search runs from the
  // oldest slot to the newest and the last hit wins.
  for (genvar port = 0; port < PORTS; port++) begin : g_lookup
    for (genvar way = 0; way < WAYS_USED; way++) begin : g_way
      always_comb begin
        logic [SLOT_WIDTH-1:0] slot;
        lookup_hit[port][way] = 1'b0;
        lookup_row[port][way] = '0;
        for (int age = DEPTH; age >= 1; age--) begin
          slot = write_slot_q - SLOT_WIDTH'(age);
          if (entry_valid_q[slot] && entry_index_q[slot] == lookup_index[port]
              && entry_way_q[slot] == WAY_SELECT_WIDTH'(way)) begin
            lookup_hit[port][way] = 1'b1;
            lookup_row[port][way] = entry_row_q[slot];
          end
        end
      end
    end
  end

endmodule
