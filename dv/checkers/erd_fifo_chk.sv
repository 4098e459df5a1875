module erd_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 8,
    localparam int COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [COUNT_WIDTH-1:0] fill_count,
    input logic [COUNT_WIDTH-1:0] free_count
);

  localparam logic [COUNT_WIDTH-1:0] DEPTH_COUNT = COUNT_WIDTH'(DEPTH);
  localparam logic [COUNT_WIDTH:0] DEPTH_SUM = (COUNT_WIDTH + 1)'(DEPTH);

  logic push_fire;
  logic pop_fire;
  logic full;
  logic empty;
  logic pop_stalled;
  logic [COUNT_WIDTH-1:0] next_fill;

  assign push_fire = push_valid && push_ready;
  assign pop_fire = pop_valid && pop_ready;
  assign full = fill_count == DEPTH_COUNT;
  assign empty = fill_count == '0;
  assign pop_stalled = pop_valid && !pop_ready;
  assign next_fill = fill_count + COUNT_WIDTH'(push_fire) - COUNT_WIDTH'(pop_fire);

  // SCOREBOARD
  logic [WIDTH-1:0] expected_queue [$];
  logic [WIDTH-1:0] expected_head;
  logic             expected_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_queue.delete();
    end else begin
      if (pop_fire && expected_queue.size() != 0) void'(expected_queue.pop_front());
      if (push_fire) expected_queue.push_back(push_data);
    end
  end

  always_comb begin
    expected_empty = expected_queue.size() == 0;
    expected_head  = expected_empty ? '0 : expected_queue[0];
  end

  // KNOWN VALUES
  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock
  input_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}));
  output_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {push_ready, pop_valid, fill_count, free_count}
  ));
  pop_data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> !$isunknown(pop_data));

  // FULL AND EMPTY
  full_not_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push_ready);
  room_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) !full |-> push_ready);
  empty_not_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop_valid);
  filled_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> pop_valid);
  ready_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_ready == (expected_queue.size() != DEPTH));
  valid_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == !expected_empty);

  // COUNTS
  count_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, fill_count} + {1'b0, free_count} == DEPTH_SUM);
  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= DEPTH_COUNT);
  count_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fill_count == $past(next_fill));
  count_model_a :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_count) == expected_queue.size());

  // ORDER
  pop_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_fire |-> !expected_empty && pop_data == expected_head);

  // HOLD UNDER BACKPRESSURE
  pop_hold_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_stalled |=> pop_valid);
  pop_hold_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_stalled |=> $stable(pop_data));

  // verilator lint_on SYNCASYNCNET

endmodule
