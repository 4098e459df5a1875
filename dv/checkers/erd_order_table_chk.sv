module erd_order_table_chk
  import erd_pkg::*;
#(
    parameter int DEPTH = HISTORY_DEPTH,
    localparam int SLOT_WIDTH = $clog2(DEPTH),
    localparam int LOG_DEPTH = 2 * DEPTH
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] phase,

    // HISTORY
    input logic                      history_push,
    input logic [OPEN_SET_WIDTH-1:0] push_set,
    input logic [     WAY_WIDTH-1:0] push_way,
    input logic [      SLOT_WIDTH:0] push_slot,
    input logic [         DEPTH-1:0] history_valid,

    // ARRAY WRITES
    input logic                      order_write_valid,
    input logic                      report_write_valid,
    input logic                      write_superseded,
    input logic [      SLOT_WIDTH:0] query_slot,
    input logic [OPEN_SET_WIDTH-1:0] write_set,
    input logic [     WAY_WIDTH-1:0] write_way,
    input logic [          WAYS-1:0] bank_enable,
    input logic                      bank_write,
    input logic                      init_write,

    // SUB-SLOTS
    input logic apply_valid_a0,
    input logic apply_report_a0,
    input logic apply_valid_a1,
    input logic predicted_report_a0
);

  logic write_attempt;

  assign write_attempt = order_write_valid || report_write_valid;

  // PUSH LOG
  // A log of twice the ring depth, kept apart from the ring and indexed by its own push count.
  logic [OPEN_SET_WIDTH-1:0] log_set[LOG_DEPTH];
  logic [WAY_WIDTH-1:0] log_way[LOG_DEPTH];
  logic [LOG_DEPTH-1:0] log_written;
  logic [SLOT_WIDTH:0] push_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= '0;
      log_written  <= '0;
    end else begin
      if (history_push) begin
        log_set[push_count_q] <= push_set;
        log_way[push_count_q] <= push_way;
        log_written[push_count_q] <= 1'b0;
        push_count_q <= push_count_q + 1'b1;
      end
      if (write_attempt) log_written[query_slot] <= 1'b1;
    end
  end

  // YOUNGER WRITE OF THE SAME SET AND WAY
  logic [SLOT_WIDTH:0] query_age;
  logic younger_exists;

  assign query_age = push_count_q - query_slot;

  always_comb begin
    younger_exists = 1'b0;
    for (int age = 1; age < LOG_DEPTH; age++) begin
      if (age < int'(query_age)
          && log_set[push_count_q-(SLOT_WIDTH+1)'(age)] == log_set[query_slot]
          && log_way[push_count_q-(SLOT_WIDTH+1)'(age)] == log_way[query_slot]) begin
        younger_exists = 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // HISTORY
  ring_depth_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(history_valid) <= DEPTH);
  ring_pointer_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_slot == push_count_q);
  written_entry_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_attempt |-> query_age >= 1 && int'(query_age) <= DEPTH);

  // ONE WRITE PER EVENT
  push_in_a1_a :
  assert property (@(posedge clk) disable iff (!rst_n) history_push |-> apply_valid_a1 && phase[0]);
  one_way_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write && !init_write |-> $onehot0(
      bank_enable
  ));
  written_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_attempt |-> !log_written[query_slot]);
  write_matches_push_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_attempt |-> write_set == log_set[query_slot] && write_way == log_way[query_slot]);
  order_write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_write_valid |-> phase == PHASE_ORDER_WRITE);
  report_write_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_write_valid |-> phase == PHASE_REPORT_WRITE);

  // DROPPED WRITES
  dropped_has_younger_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_attempt && write_superseded |-> younger_exists);
  kept_has_no_younger_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_attempt && !write_superseded |-> !younger_exists);
  dropped_writes_nothing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_attempt && write_superseded && !init_write |-> bank_enable == '0);

  // SUB-SLOT OWNER
  predicted_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid_a0 |-> predicted_report_a0 == apply_report_a0);

  // verilator lint_on SYNCASYNCNET

endmodule
