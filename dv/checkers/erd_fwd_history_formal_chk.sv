module erd_fwd_history_formal_chk
  import erd_pkg::*;
#(
    parameter int INDEX_WIDTH = OPEN_SET_WIDTH,
    parameter int ROW_WIDTH = ORDER_ENTRY_WIDTH,
    parameter int WAYS_USED = WAYS,
    parameter int DEPTH = HISTORY_DEPTH,
    parameter int PORTS = 2,
    localparam int WAY_SELECT_WIDTH = WAYS_USED > 1 ? $clog2(WAYS_USED) : 1
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [PORTS-1:0]                                      push_valid,
    input logic [PORTS-1:0][     INDEX_WIDTH-1:0]                push_index,
    input logic [PORTS-1:0][WAY_SELECT_WIDTH-1:0]                push_way,
    input logic [PORTS-1:0][       ROW_WIDTH-1:0]                push_row,
    input logic [PORTS-1:0][     INDEX_WIDTH-1:0]                lookup_index,
    input logic [PORTS-1:0][       WAYS_USED-1:0]                lookup_hit,
    input logic [PORTS-1:0][       WAYS_USED-1:0][ROW_WIDTH-1:0] lookup_row
);

  // PUSH LOG
  // The last DEPTH pushes, newest first, kept apart from the ring. Port 1 is the newer push.
  logic [DEPTH-1:0] log_valid_q;
  logic [INDEX_WIDTH-1:0] log_index_q[DEPTH];
  logic [WAY_SELECT_WIDTH-1:0] log_way_q[DEPTH];
  logic [ROW_WIDTH-1:0] log_row_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= '0;
    end else begin
      case (push_valid)
        2'b01, 2'b10: log_valid_q <= {log_valid_q[DEPTH-2:0], 1'b1};
        2'b11: log_valid_q <= {log_valid_q[DEPTH-3:0], 2'b11};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid == 2'b11) begin
      for (int age = DEPTH - 1; age > 1; age--) begin
        log_index_q[age] <= log_index_q[age-2];
        log_way_q[age]   <= log_way_q[age-2];
        log_row_q[age]   <= log_row_q[age-2];
      end
      log_index_q[1] <= push_index[0];
      log_way_q[1]   <= push_way[0];
      log_row_q[1]   <= push_row[0];
      log_index_q[0] <= push_index[1];
      log_way_q[0]   <= push_way[1];
      log_row_q[0]   <= push_row[1];
    end else if (push_valid != '0) begin
      for (int age = DEPTH - 1; age > 0; age--) begin
        log_index_q[age] <= log_index_q[age-1];
        log_way_q[age]   <= log_way_q[age-1];
        log_row_q[age]   <= log_row_q[age-1];
      end
      log_index_q[0] <= push_valid[1] ? push_index[1] : push_index[0];
      log_way_q[0]   <= push_valid[1] ? push_way[1] : push_way[0];
      log_row_q[0]   <= push_valid[1] ? push_row[1] : push_row[0];
    end
  end

  // EXPECTED LOOKUP, youngest first
  logic [PORTS-1:0][WAYS_USED-1:0] expect_hit;
  logic [PORTS-1:0][WAYS_USED-1:0][ROW_WIDTH-1:0] expect_row;

  always_comb begin
    expect_hit = '0;
    expect_row = '0;
    for (int port = 0; port < PORTS; port++) begin
      for (int way = 0; way < WAYS_USED; way++) begin
        for (int age = DEPTH - 1; age >= 0; age--) begin
          if (log_valid_q[age] && log_index_q[age] == lookup_index[port]
              && log_way_q[age] == WAY_SELECT_WIDTH'(way)) begin
            expect_hit[port][way] = 1'b1;
            expect_row[port][way] = log_row_q[age];
          end
        end
      end
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // LOOKUP
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    lookup_hit_a :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_hit[port] == expect_hit[port]);

    for (genvar way = 0; way < WAYS_USED; way++) begin : g_way
      lookup_row_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          expect_hit[port][way] |-> lookup_row[port][way] == expect_row[port][way]);
    end
  end

  // verilator lint_on SYNCASYNCNET

endmodule
