module erd_exposure_chk
  import erd_pkg::*;
#(
    parameter int WAYS_USED   = 1,
    parameter int INDEX_WIDTH = ACCOUNT_INDEX_WIDTH,
    parameter int ROW_WIDTH   = ACCOUNT_STATE_WIDTH
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] phase,
    input logic                   init_active,

    // pushes at a1
    input logic                   apply_valid_a1,
    input logic                   apply_report_a1,
    input logic                   push_valid_a1,
    input logic [INDEX_WIDTH-1:0] push_index,
    input logic [  WAY_WIDTH-1:0] push_way,
    input logic [  ROW_WIDTH-1:0] push_row,

    // array port
    input logic [  WAYS_USED-1:0] ram_enable,
    input logic                   ram_write,
    input logic [INDEX_WIDTH-1:0] ram_address,
    input logic [  ROW_WIDTH-1:0] ram_write_data
);

  localparam int LANES = 2;

  typedef struct {
    longint window;
    longint sequence_number;
    logic [INDEX_WIDTH-1:0] index;
    logic [WAY_WIDTH-1:0] way;
    logic [ROW_WIDTH-1:0] row;
  } push_record_t;

  logic [WAYS_USED-1:0] write_ways;
  logic write_fire;
  logic [WAY_WIDTH-1:0] write_way;

  assign write_ways = ram_write ? ram_enable : '0;
  assign write_fire = !init_active && write_ways != '0;

  always_comb begin
    write_way = '0;
    for (int way = 0; way < WAYS_USED; way++) begin
      if (write_ways[way]) write_way = WAY_WIDTH'(way);
    end
  end

  // KNOWN CONTROLS
  control_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {phase, init_active, apply_valid_a1, push_valid_a1, ram_enable}
  ));

  // SLOTS
  // One push per applied event, in its a1 cycle, and array writes only in the two write slots.
  push_in_a1_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid_a1 |-> apply_valid_a1 && phase[0]);
  write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> phase[1]);
  one_way_a :
  assert property (@(posedge clk) disable iff (!rst_n) !init_active |-> $onehot0(write_ways));

  // SCOREBOARD
  // Every push comes due in the next round at its lane's write slot. It must land then, unless a
  // younger push to the same row and way already exists, and no landing may be older than one
  // that already landed there.
  longint push_count;
  longint window_count;
  push_record_t lane_queue[LANES][$];
  localparam int LOCATIONS = 2 ** (INDEX_WIDTH + WAY_WIDTH);

  // sequence numbers start at 1, so 0 means none yet
  longint youngest_push[LOCATIONS];
  longint youngest_landing[LOCATIONS];

  logic due_valid;
  logic due_expected;
  logic write_matches;
  logic landing_in_order;
  logic write_was_due;
  logic stale_push;
  push_record_t due;

  // The slot lane is phase bit 0, the order lane at phase 2 and the report lane at phase 3.
  always_comb begin
    due = '{default: 0};
    if (lane_queue[phase[0]].size() != 0) due = lane_queue[phase[0]][0];
    due_valid = phase[1] && lane_queue[phase[0]].size() != 0 && due.window == window_count - 1;
    stale_push = lane_queue[phase[0]].size() != 0 && due.window < window_count - 1;
    due_expected = due_valid && youngest_push[{due.index, due.way}] == due.sequence_number;
    write_was_due = due_valid;
    write_matches = due_valid && ram_address == due.index && write_way == due.way
        && ram_write_data == due.row;
    landing_in_order = youngest_landing[{ram_address, write_way}] < due.sequence_number;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count   <= 0;
      window_count <= 0;
      for (int lane = 0; lane < LANES; lane++) lane_queue[lane].delete();
      for (int location = 0; location < LOCATIONS; location++) begin
        youngest_push[location]    <= 0;
        youngest_landing[location] <= 0;
      end
    end else begin
      if (write_fire && write_matches) begin
        youngest_landing[{ram_address, write_way}] <= due.sequence_number;
      end
      if (due_valid) void'(lane_queue[phase[0]].pop_front());
      if (push_valid_a1 && apply_valid_a1) begin
        push_count <= push_count + 1;
        lane_queue[apply_report_a1].push_back('{window_count, push_count + 1, push_index, push_way,
                                              push_row});
        youngest_push[{push_index, push_way}] <= push_count + 1;
      end
      if (phase == PHASE_REPORT_WRITE) window_count <= window_count + 1;
    end
  end

  // At most one landing per event, only for a due push, with its own row.
  no_stale_push_a :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_push);
  write_due_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> write_was_due && write_matches);
  write_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> landing_in_order);
  write_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) due_expected |-> write_fire);
  write_dropped_a :
  assert property (@(posedge clk) disable iff (!rst_n) due_valid && !due_expected |-> !write_fire);

endmodule
