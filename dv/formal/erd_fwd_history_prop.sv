module erd_fwd_history_prop
  import erd_pkg::*;
#(
    parameter int INDEX_WIDTH = 2,
    parameter int ROW_WIDTH = 4,
    parameter int WAYS_USED = WAYS,
    parameter int DEPTH = 4,
    localparam int PORTS = 2,
    localparam int WAY_SELECT_WIDTH = WAYS_USED > 1 ? $clog2(WAYS_USED) : 1,
    localparam int AGE_WIDTH = $clog2(DEPTH + 3)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [PORTS-1:0]                       push_valid,
    input logic [PORTS-1:0][     INDEX_WIDTH-1:0] push_index,
    input logic [PORTS-1:0][WAY_SELECT_WIDTH-1:0] push_way,
    input logic [PORTS-1:0][       ROW_WIDTH-1:0] push_row,
    input logic [PORTS-1:0][     INDEX_WIDTH-1:0] lookup_index
);

  localparam logic [AGE_WIDTH-1:0] AGE_LIMIT = AGE_WIDTH'(DEPTH);

  logic [PORTS-1:0][WAYS_USED-1:0]                lookup_hit;
  logic [PORTS-1:0][WAYS_USED-1:0][ROW_WIDTH-1:0] lookup_row;

  erd_fwd_history #(
      .INDEX_WIDTH(INDEX_WIDTH),
      .ROW_WIDTH  (ROW_WIDTH),
      .WAYS_USED  (WAYS_USED),
      .DEPTH      (DEPTH),
      .PORTS      (PORTS)
  ) u_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  (push_valid),
      .push_index  (push_index),
      .push_way    (push_way),
      .push_row    (push_row),
      .lookup_index(lookup_index),
      .lookup_hit  (lookup_hit),
      .lookup_row  (lookup_row)
  );

  // RESET
  logic checking;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  ()
  );

  // TRACKED INDEX AND WAY
  // read_slang drops the anyconst attribute, so tracked values are held registers with a free
  // initial value, which the solver picks like constants.
  logic [INDEX_WIDTH-1:0] tracked_index;
  logic [WAY_SELECT_WIDTH-1:0] tracked_way;

  always_ff @(posedge clk) begin
    tracked_index <= tracked_index;
    tracked_way   <= tracked_way;
  end

  always_comb assume (int'(tracked_way) < WAYS_USED);

  // Age counts the pushes made after the youngest tracked push, so the entry is still in the ring
  // while the age is below DEPTH. Port 1 is the younger push of a cycle.
  logic [PORTS-1:0] tracked_push;
  logic tracked_seen_q;
  logic [AGE_WIDTH-1:0] tracked_age_q;
  logic [ROW_WIDTH-1:0] tracked_row_q;
  logic tracked_in_ring;
  logic [AGE_WIDTH-1:0] push_count;

  for (genvar port = 0; port < PORTS; port++) begin : g_tracked
    assign tracked_push[port] = push_valid[port] && push_index[port] == tracked_index
        && push_way[port] == tracked_way;
  end

  assign push_count = AGE_WIDTH'(push_valid[0]) + AGE_WIDTH'(push_valid[1]);
  assign tracked_in_ring = tracked_seen_q && tracked_age_q < AGE_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_seen_q <= 1'b0;
      tracked_age_q  <= '0;
    end else if (tracked_push[1]) begin
      tracked_seen_q <= 1'b1;
      tracked_age_q  <= '0;
    end else if (tracked_push[0]) begin
      tracked_seen_q <= 1'b1;
      tracked_age_q  <= AGE_WIDTH'(push_valid[1]);
    end else if (tracked_in_ring) begin
      tracked_age_q <= tracked_age_q + push_count;
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_push[1]) tracked_row_q <= push_row[1];
    else if (tracked_push[0]) tracked_row_q <= push_row[0];
  end

  // LOOKUP, both ports
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    always_comb begin
      if (checking && lookup_index[port] == tracked_index) begin
        lookup_hit_a : assert (lookup_hit[port][tracked_way] == tracked_in_ring);
        lookup_row_a : assert (!tracked_in_ring || lookup_row[port][tracked_way] == tracked_row_q);
      end
    end
  end

  // INDUCTION INVARIANTS
  // These tie the ring's slots to the tracked age so that k-induction closes in a few steps. The
  // tracked push sits exactly age slots below the newest one, and no newer slot, and no slot at
  // all once it has left the ring, holds its index and way.
  localparam int SLOT_WIDTH = $clog2(DEPTH);

  logic [SLOT_WIDTH-1:0] tracked_slot;

  assign tracked_slot = u_history.write_slot_q - SLOT_WIDTH'(1) - SLOT_WIDTH'(tracked_age_q);

  always_comb begin
    if (checking) begin
      if (tracked_in_ring) begin
        assert (u_history.entry_valid_q[tracked_slot]);
        assert (u_history.entry_index_q[tracked_slot] == tracked_index);
        assert (u_history.entry_way_q[tracked_slot] == tracked_way);
        assert (u_history.entry_row_q[tracked_slot] == tracked_row_q);
      end
      for (int age = 0; age < DEPTH; age++) begin
        logic [SLOT_WIDTH-1:0] slot;
        slot = u_history.write_slot_q - SLOT_WIDTH'(1) - SLOT_WIDTH'(age);
        if (!tracked_in_ring || AGE_WIDTH'(age) < tracked_age_q) begin
          assert (!(u_history.entry_valid_q[slot] && u_history.entry_index_q[slot] == tracked_index
              && u_history.entry_way_q[slot] == tracked_way));
        end
      end
      assert (tracked_age_q <= AGE_LIMIT + AGE_WIDTH'(1));
    end
  end

endmodule
