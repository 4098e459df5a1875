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

    input logic    eval_all_apply_valid_a1,
    input logic    eval_all_apply_report_a1,
    input logic    eval_all_apply_accept_a1,
    input reason_e eval_all_apply_reason_a1,
    input logic    otable_kill_visit_mark_a1,
    input logic    expo_audit_valid_a2,

    input logic [31:0] audit_regs_counter_value,

    // internal
    input logic                        header_valid_a2,
    input logic                        header_zero_a2,
    input logic                        record_push,
    input logic                        record_drop,
    input logic                        second_valid_q,
    input logic                        fifo_push_valid,
    input logic                        fifo_push_ready,
    input logic [FIFO_COUNT_WIDTH-1:0] fifo_free_count
);

  localparam logic [FIFO_COUNT_WIDTH-1:0] RECORD_BEATS = FIFO_COUNT_WIDTH'(2);

  logic audit_fire;
  logic audit_mid_q;  // first beat of a record has left

  assign audit_fire = m_audit_tvalid && m_audit_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) audit_mid_q <= 1'b0;
    else if (audit_fire) audit_mid_q <= !audit_mid_q;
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
  assert property (@(posedge clk) disable iff (!rst_n) record_push |=> second_valid_q);
  beats_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(record_push && second_valid_q));
  records_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) header_valid_a2 |=> !header_valid_a2);

  // FIFO ROOM
  fifo_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push_valid |-> fifo_push_ready);
  drop_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_drop |-> fifo_free_count < RECORD_BEATS);

  // SOURCES
  verdict_reason_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a1 && !eval_all_apply_report_a1
      |-> eval_all_apply_accept_a1 == (eval_all_apply_reason_a1 == REASON_NONE));
  mark_in_visit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otable_kill_visit_mark_a1 |-> eval_all_apply_valid_a1 && eval_all_apply_report_a1);
  figures_follow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_valid_a2 && !header_zero_a2 |-> expo_audit_valid_a2);

  // verilator lint_on SYNCASYNCNET

endmodule
