module erd_audit_chk
  import erd_pkg::*;
#(
    localparam int FIFO_COUNT_WIDTH = $clog2(AUDIT_FIFO_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                  m_audit_tvalid,
    input logic                  m_audit_tready,
    input logic [BEAT_WIDTH-1:0] m_audit_tdata,
    input logic                  m_audit_tlast,

    // Only the kind of the order lane is checked.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t   ingress_all_order_w5,
    // verilator lint_on UNUSEDSIGNAL
    input reason_e eval_audit_reason_l5,
    input logic    otable_audit_report_hit_l5,
    input logic    otable_audit_overfill_l5,
    input logic    otable_kill_visit_mark_l5,

    input logic [31:0] audit_regs_counter_value,

    // internal
    input logic [          PHASES-1:0] phase_one_hot_q,
    input logic                        order_record,
    input logic                        report_record,
    input logic                        cancel_record,
    input logic                        visit_w5,
    input logic                        head_cycle,
    input logic                        head_valid,
    input logic                        record_push,
    input logic                        record_drop,
    input logic                        tail_due_q,
    input logic                        fifo_push_valid,
    input logic                        fifo_push_ready,
    input logic [FIFO_COUNT_WIDTH-1:0] fifo_free_count
);

  localparam logic [FIFO_COUNT_WIDTH-1:0] RECORD_BEATS = FIFO_COUNT_WIDTH'(2);

  logic audit_fire;
  logic audit_mid_q;  // first beat of a record has left
  logic round_l5;
  logic [1:0] round_records;
  logic [1:0] round_heads_q;  // records started since L5
  logic [1:0] round_expect_q;

  assign audit_fire = m_audit_tvalid && m_audit_tready;
  assign round_l5 = phase_one_hot_q[1];
  assign round_records = 2'(order_record) + 2'(report_record || cancel_record);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) audit_mid_q <= 1'b0;
    else if (audit_fire) audit_mid_q <= !audit_mid_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_heads_q  <= '0;
      round_expect_q <= '0;
    end else if (round_l5) begin
      round_heads_q  <= 2'(head_valid);
      round_expect_q <= round_records;
    end else if (head_cycle && head_valid) begin
      round_heads_q <= round_heads_q + 1'b1;
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // KNOWN VALUES
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_audit_tvalid, audit_regs_counter_value}
  ));
  data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_audit_tvalid |-> !$isunknown(
      {m_audit_tdata, m_audit_tlast}
  ));
  sink_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(m_audit_tready));

  // AXI4-STREAM
  // Checked from the edge after a low reset, because a reset held from time zero has no falling
  // edge and the flops take it only at the first clock.
  valid_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !m_audit_tvalid);
  stall_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_audit_tvalid && !m_audit_tready |=> m_audit_tvalid
      && $stable(
      m_audit_tdata
  ) && $stable(
      m_audit_tlast
  ));

  // WHOLE RECORDS
  first_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      audit_fire && !audit_mid_q |-> !m_audit_tlast);
  second_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) audit_fire && audit_mid_q |-> m_audit_tlast);
  record_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) record_push |=> tail_due_q);
  beats_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(record_push && tail_due_q));
  head_phases_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_cycle == (phase_one_hot_q[1] || phase_one_hot_q[3]));

  // RECORDS PER ROUND
  // Every event of the round that makes a record gets exactly one head, written or dropped.
  round_heads_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_one_hot_q[0] |-> round_heads_q == round_expect_q);

  // FIFO ROOM
  fifo_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push_valid |-> fifo_push_ready);
  drop_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_drop |-> fifo_free_count < RECORD_BEATS);

  // SOURCES
  // A gate cancel comes only from a visit, report results only with a report, and a reason only
  // with an order.
  mark_in_visit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_l5 && otable_kill_visit_mark_l5 |-> visit_w5);
  report_hit_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_l5 && (otable_audit_report_hit_l5 || otable_audit_overfill_l5) |-> report_record);
  reason_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_l5 && eval_audit_reason_l5 != REASON_NONE |-> order_record);

  // verilator lint_on SYNCASYNCNET

endmodule
