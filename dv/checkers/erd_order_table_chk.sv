module erd_order_table_chk
  import erd_pkg::*;
#(
    localparam int LANES = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic [PHASES-1:0] phase,
    input logic              init_active,

    // ARRAY
    input logic [WAYS-1:0] bank_enable,
    input logic            bank_write,

    // HISTORY
    input logic [LANES-1:0]                     push_valid,
    input logic [LANES-1:0][OPEN_SET_WIDTH-1:0] push_set,
    input logic [LANES-1:0][     WAY_WIDTH-1:0] push_way,

    // VIEWS
    input logic      [LANES-1:0] key_event_w3,
    input logic      [LANES-1:0] key_event_w4,
    input way_bits_t [LANES-1:0] reduce_bits,
    input way_bits_t [LANES-1:0] resolve_bits,

    // WALKER RESULT
    input logic visit_valid_l5,
    input logic visit_mark_l5
);

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // PHASE
  phase_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(phase));

  // ONE WAY PER WRITE, IN ITS SLOT
  one_way_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write && !init_active |-> $onehot0(
      bank_enable
  ));
  write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write && !init_active && bank_enable != '0 |-> phase[2] || phase[3]);
  read_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bank_write && bank_enable != '0 |-> phase[0] || phase[1]);

  // PUSHES
  // Both events of a round push at L4, and one way gets only the later image.
  push_in_l4_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid != '0 |-> phase[0]);
  push_ways_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid == '1 |-> push_set[0] != push_set[1] || push_way[0] != push_way[1]);

  // UNIQUE KEYS
  // A session and client order id is in at most one way of its set, both in the view before the
  // round and after the bypass of round W+3. A second match means a lost or stale forward.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    unique_before_round_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[1] && key_event_w3[lane] |-> $onehot0(
        reduce_bits[lane].match
    ));
    unique_in_round_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase[0] && key_event_w4[lane] |-> $onehot0(
        resolve_bits[lane].match
    ));
  end

  // WALKER
  mark_only_visit_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_mark_l5 |-> visit_valid_l5);

  // verilator lint_on SYNCASYNCNET

endmodule
