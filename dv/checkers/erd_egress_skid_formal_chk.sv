module erd_egress_skid_formal_chk
  import erd_pkg::*;
#(
    localparam int COUNT_WIDTH = $clog2(SKID_DEPTH) + 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 client_push_valid,
    input logic         [       BEAT_WIDTH-1:0] client_push_data,
    input logic                                 client_pop,
    input logic         [      COUNT_WIDTH-1:0] client_free_count,
    input logic                                 kill_ingress_cancel_valid,
    input order_beat0_t                         kill_ingress_cancel_record,
    input logic                                 ingress_kill_cancel_ready,
    input logic                                 m_egress_tvalid,
    input logic                                 m_egress_tready,
    input logic         [       BEAT_WIDTH-1:0] m_egress_tdata,
    input logic                                 m_egress_tlast,
    input logic         [EGRESS_USER_WIDTH-1:0] m_egress_tuser
);

  typedef struct packed {
    logic [SEQUENCE_WIDTH-1:0] sequence_number;
    logic last;
    logic [BEAT_WIDTH-1:0] data;
  } client_beat_t;

  // EGRESS BEATS
  egress_user_t egress_user;
  logic egress_fire;
  logic client_fire;
  logic gate_fire;

  assign egress_user = egress_user_t'(m_egress_tuser);
  assign egress_fire = m_egress_tvalid && m_egress_tready;
  assign client_fire = egress_fire && !egress_user.gate_originated;
  assign gate_fire   = egress_fire && egress_user.gate_originated;

  // CLIENT RECORD NUMBERING
  // Client records are pushed as two beats each and numbered from 0 after reset.
  logic push_second_q;
  logic [SEQUENCE_WIDTH-1:0] push_sequence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_second_q   <= 1'b0;
      push_sequence_q <= '0;
    end else if (client_push_valid) begin
      push_second_q <= !push_second_q;
      if (push_second_q) push_sequence_q <= push_sequence_q + 1'b1;
    end
  end

  // CLIENT BEAT SCOREBOARD
  client_beat_t client_queue[$];
  client_beat_t client_head;
  logic client_empty;
  int client_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_queue.delete();
    end else begin
      if (client_fire && client_queue.size() != 0) void'(client_queue.pop_front());
      if (client_push_valid)
        client_queue.push_back('{push_sequence_q, push_second_q, client_push_data});
    end
  end

  always_comb begin
    client_count = client_queue.size();
    client_empty = client_count == 0;
    client_head  = client_empty ? '0 : client_queue[0];
  end

  // GATE CANCEL
  logic cancel_take;
  logic cancel_held_q;
  logic cancel_second_q;
  order_beat0_t cancel_record_q;
  logic [SEQUENCE_WIDTH-1:0] cancel_sequence_q;

  assign cancel_take = kill_ingress_cancel_valid && ingress_kill_cancel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_held_q     <= 1'b0;
      cancel_second_q   <= 1'b0;
      cancel_sequence_q <= '0;
    end else if (cancel_take) begin
      cancel_held_q <= 1'b1;
    end else if (gate_fire) begin
      cancel_second_q <= !m_egress_tlast;
      if (m_egress_tlast) begin
        cancel_held_q     <= 1'b0;
        cancel_sequence_q <= cancel_sequence_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cancel_take) cancel_record_q <= kill_ingress_cancel_record;
  end

  // RECORDS
  logic record_open_q;
  logic record_gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_open_q <= 1'b0;
      record_gate_q <= 1'b0;
    end else if (egress_fire) begin
      record_open_q <= !m_egress_tlast;
      record_gate_q <= egress_user.gate_originated;
    end
  end

  // WAITING
  logic [1:0] cancel_wait_q;
  logic [1:0] client_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_wait_q <= '0;
    end else if (!cancel_held_q || gate_fire && m_egress_tlast) begin
      cancel_wait_q <= '0;
    end else if (client_fire && m_egress_tlast && cancel_wait_q != '1) begin
      cancel_wait_q <= cancel_wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_wait_q <= '0;
    end else if (client_empty || client_fire) begin
      client_wait_q <= '0;
    end else if (gate_fire && m_egress_tlast && client_wait_q != '1) begin
      client_wait_q <= client_wait_q + 1'b1;
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // SKID ROOM, assumed by the proof
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_push_valid |-> client_free_count != '0);

  // SKID COUNT
  free_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(client_free_count) == SKID_DEPTH - client_count);
  pop_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_pop == client_fire);

  // CLIENT ORDER, LOSS AND DUPLICATION
  client_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_fire |-> !client_empty
      && m_egress_tdata == client_head.data && m_egress_tlast == client_head.last
      && egress_user.sequence_number == client_head.sequence_number);

  // GATE CANCELS
  cancel_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) ingress_kill_cancel_ready == !cancel_held_q);
  cancel_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) gate_fire |-> cancel_held_q);
  cancel_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) gate_fire && !cancel_second_q |->
      m_egress_tdata == BEAT_WIDTH'(cancel_record_q) && !m_egress_tlast);
  cancel_second_a :
  assert property (@(posedge clk) disable iff (!rst_n) gate_fire && cancel_second_q |->
      m_egress_tdata == '0 && m_egress_tlast);
  cancel_sequence_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_fire |-> egress_user.sequence_number == cancel_sequence_q);

  // WHOLE RECORDS
  record_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_open_q && m_egress_tvalid |-> egress_user.gate_originated == record_gate_q);

  // ALTERNATION
  cancel_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) cancel_wait_q <= 2'd1);
  client_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_wait_q <= 2'd1);

  // NO IDLE CYCLE
  merge_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      client_count != 0 || cancel_held_q && !(record_open_q && !record_gate_q) |-> m_egress_tvalid);

  // HOLD UNDER BACKPRESSURE
  stall_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_egress_tvalid && !m_egress_tready |=>
      m_egress_tvalid && $stable(
      m_egress_tdata
  ) && $stable(
      m_egress_tlast
  ) && $stable(
      m_egress_tuser
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
