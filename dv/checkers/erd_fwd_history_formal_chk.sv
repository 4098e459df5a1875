module erd_fwd_history_formal_chk
  import erd_pkg::*;
#(
    parameter int INDEX_WIDTH = OPEN_SET_WIDTH,
    parameter int ROW_WIDTH = ORDER_ENTRY_WIDTH,
    parameter int WAYS_USED = WAYS,
    parameter int DEPTH = HISTORY_DEPTH,
    localparam int SLOT_WIDTH = $clog2(DEPTH)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  push_valid,
    input logic [INDEX_WIDTH-1:0]                push_index,
    input logic [  WAY_WIDTH-1:0]                push_way,
    input logic [  ROW_WIDTH-1:0]                push_row,
    input logic [   SLOT_WIDTH:0]                push_slot,
    input logic [INDEX_WIDTH-1:0]                lookup_index,
    input logic [  WAYS_USED-1:0]                lookup_hit,
    input logic [  WAYS_USED-1:0][ROW_WIDTH-1:0] lookup_row,
    input logic [   SLOT_WIDTH:0]                query_slot,
    input logic                                  query_superseded
);

  // PUSH LOG
  // The last DEPTH pushes, newest first, kept apart from the ring.
  logic [DEPTH-1:0] log_valid_q;
  logic [INDEX_WIDTH-1:0] log_index_q[DEPTH];
  logic [WAY_WIDTH-1:0] log_way_q[DEPTH];
  logic [ROW_WIDTH-1:0] log_row_q[DEPTH];
  logic [SLOT_WIDTH:0] push_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q  <= '0;
      push_count_q <= '0;
    end else if (push_valid) begin
      log_valid_q  <= {log_valid_q[DEPTH-2:0], 1'b1};
      push_count_q <= push_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      for (int age = DEPTH - 1; age > 0; age--) begin
        log_index_q[age] <= log_index_q[age-1];
        log_way_q[age]   <= log_way_q[age-1];
        log_row_q[age]   <= log_row_q[age-1];
      end
      log_index_q[0] <= push_index;
      log_way_q[0]   <= push_way;
      log_row_q[0]   <= push_row;
    end
  end

  // EXPECTED LOOKUP, youngest first
  logic [WAYS_USED-1:0] expect_hit;
  logic [WAYS_USED-1:0][ROW_WIDTH-1:0] expect_row;

  always_comb begin
    expect_hit = '0;
    expect_row = '0;
    for (int way = 0; way < WAYS_USED; way++) begin
      for (int age = DEPTH - 1; age >= 0; age--) begin
        if (log_valid_q[age] && log_index_q[age] == lookup_index
            && log_way_q[age] == WAY_WIDTH'(way)) begin
          expect_hit[way] = 1'b1;
          expect_row[way] = log_row_q[age];
        end
      end
    end
  end

  logic check_lookup_q1;
  logic check_lookup_q2;
  logic [WAYS_USED-1:0] expect_hit_q1;
  logic [WAYS_USED-1:0] expect_hit_q2;
  logic [WAYS_USED-1:0][ROW_WIDTH-1:0] expect_row_q1;
  logic [WAYS_USED-1:0][ROW_WIDTH-1:0] expect_row_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_lookup_q1 <= 1'b0;
      check_lookup_q2 <= 1'b0;
    end else begin
      check_lookup_q1 <= 1'b1;
      check_lookup_q2 <= check_lookup_q1;
    end
  end

  always_ff @(posedge clk) begin
    expect_hit_q1 <= expect_hit;
    expect_row_q1 <= expect_row;
    expect_hit_q2 <= expect_hit_q1;
    expect_row_q2 <= expect_row_q1;
  end

  // EXPECTED SUPERSEDED ANSWER
  logic [SLOT_WIDTH:0] query_age;
  logic query_in_ring;
  logic expect_superseded;

  assign query_age = push_count_q - query_slot;
  assign query_in_ring = query_age != '0 && int'(query_age) <= DEPTH
      && log_valid_q[int'(query_age)-1];

  always_comb begin
    expect_superseded = 1'b0;
    for (int age = 0; age < DEPTH; age++) begin
      if (query_in_ring && age < int'(query_age) - 1
          && log_index_q[age] == log_index_q[int'(query_age)-1]
          && log_way_q[age] == log_way_q[int'(query_age)-1]) begin
        expect_superseded = 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // PUSH SLOT
  push_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_slot == push_count_q);

  // LOOKUP
  lookup_hit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_lookup_q2 |-> lookup_hit == expect_hit_q2);

  for (genvar way = 0; way < WAYS_USED; way++) begin : g_way
    lookup_row_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        check_lookup_q2 && expect_hit_q2[way] |-> lookup_row[way] == expect_row_q2[way]);
  end

  // SUPERSEDED QUERY
  superseded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      query_in_ring |-> query_superseded == expect_superseded);

  // verilator lint_on SYNCASYNCNET

endmodule
