module erd_exposure_chk
  import erd_pkg::*;
#(
    parameter int WAYS_USED = 1,
    parameter int INDEX_WIDTH = ACCOUNT_INDEX_WIDTH,
    parameter int ROW_WIDTH = ACCOUNT_STATE_WIDTH,
    localparam int LANES = 2,
    localparam int WAY_SELECT_WIDTH = WAYS_USED > 1 ? $clog2(WAYS_USED) : 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PHASES-1:0] phase,
    input logic              init_active,

    // HISTORY
    input logic [LANES-1:0]                       push_valid,
    input logic [LANES-1:0][     INDEX_WIDTH-1:0] push_index,
    input logic [LANES-1:0][WAY_SELECT_WIDTH-1:0] push_way,
    input logic [LANES-1:0][       ROW_WIDTH-1:0] push_row,

    // ARRAY
    input logic [  WAYS_USED-1:0] ram_enable,
    input logic                   ram_write,
    input logic [INDEX_WIDTH-1:0] ram_address,
    input logic [  ROW_WIDTH-1:0] ram_write_data,

    // VIEWS
    input logic [LANES-1:0]                keyed,
    input logic [LANES-1:0][WAYS_USED-1:0] resolve_match,

    // FIELDS THE ROUND'S ORDER LEAVES ALONE, at L3
    input logic                   held_valid,
    input logic [INDEX_WIDTH-1:0] held_index,
    input logic [  ROW_WIDTH-1:0] held_row,
    input logic [  ROW_WIDTH-1:0] held_mask
);

  // PUSHES OF THE LAST L4
  logic [LANES-1:0] pushed_q;
  logic [LANES-1:0][INDEX_WIDTH-1:0] pushed_index_q;
  logic [LANES-1:0][WAY_SELECT_WIDTH-1:0] pushed_way_q;
  logic [LANES-1:0][ROW_WIDTH-1:0] pushed_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else if (phase[0]) begin
      pushed_q       <= push_valid;
      pushed_index_q <= push_index;
      pushed_way_q   <= push_way;
      pushed_row_q   <= push_row;
    end
  end

  // WRITE
  logic write_fire;
  logic [WAY_SELECT_WIDTH-1:0] write_way;
  logic write_pushed;

  assign write_fire = ram_write && !init_active && ram_enable != '0;

  always_comb begin
    write_way = '0;
    for (int way = 0; way < WAYS_USED; way++) begin
      if (ram_enable[way]) write_way = WAY_SELECT_WIDTH'(way);
    end
    write_pushed = 1'b0;
    for (int port = 0; port < LANES; port++) begin
      if (pushed_q[port] && pushed_index_q[port] == ram_address && pushed_way_q[port] == write_way
          && pushed_row_q[port] == ram_write_data) begin
        write_pushed = 1'b1;
      end
    end
  end

  // HELD FIELDS
  logic held_q;
  logic [INDEX_WIDTH-1:0] held_index_q;
  logic [ROW_WIDTH-1:0] held_row_q;
  logic [ROW_WIDTH-1:0] held_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else if (phase[3]) held_q <= held_valid;
  end

  always_ff @(posedge clk) begin
    if (phase[3]) begin
      held_index_q <= held_index;
      held_row_q   <= held_row & held_mask;
      held_mask_q  <= held_mask;
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  phase_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(phase));
  one_way_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> $onehot(ram_enable));
  write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> phase[2] || phase[3]);
  push_in_l4_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid != '0 |-> phase[0]);
  push_ways_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid == '1 |-> push_index[0] != push_index[1] || push_way[0] != push_way[1]);

  // Every write-back is one of the round's pushed images, so the array never takes a row that
  // the history did not forward.
  write_is_pushed_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> write_pushed);

  // Every row pushed at L4 on the held index carries the held fields, whichever lane pushes it.
  for (genvar port = 0; port < LANES; port++) begin : g_held
    held_fields_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[0] && held_q && push_valid[port] && push_index[port] == held_index_q
        |-> (push_row[port] & held_mask_q) == held_row_q);
  end

  // UNIQUE KEYS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    unique_in_round_a :
    assert property (@(posedge clk) disable iff (!rst_n) phase[0] && keyed[lane] |-> $onehot0(
        resolve_match[lane]
    ));
  end

  // verilator lint_on SYNCASYNCNET

endmodule
