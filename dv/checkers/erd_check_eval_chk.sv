module erd_check_eval_chk
  import erd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic    [        PHASE_WIDTH-1:0] ingress_all_phase_q,
    input logic    [  CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    input lane_t                             ingress_all_order_w4,
    input lane_t                             ingress_all_report_w4,
    input logic                              eval_all_apply_valid_a0,
    input logic                              eval_all_apply_report_a0,
    input lane_t                             eval_all_apply_event_a0,
    input logic                              eval_all_apply_valid_a1,
    input logic                              eval_all_apply_report_a1,
    input lane_t                             eval_all_apply_event_a1,
    input logic                              eval_all_apply_accept_a1,
    input reason_e                           eval_all_apply_reason_a1,
    input logic                              verdict_valid,
    input logic                              verdict_accept,
    input logic    [       REASON_WIDTH-1:0] verdict_reason,
    input logic    [SESSION_FIELD_WIDTH-1:0] verdict_session,
    input logic    [         COID_WIDTH-1:0] verdict_client_order_id,
    input logic    [     SEQUENCE_WIDTH-1:0] verdict_sequence
);

  // The w4 lanes are loaded four windows after the arrival window.
  localparam int unsigned W4_OFFSET = 4 * PHASES;
  localparam logic [PHASE_WIDTH-1:0] PHASE_A_FIRST = 2'd0;
  localparam logic [PHASE_WIDTH-1:0] PHASE_A_SECOND = 2'd1;
  localparam logic [PHASE_WIDTH-1:0] PHASE_B_FIRST = 2'd2;
  localparam logic [PHASE_WIDTH-1:0] PHASE_B_SECOND = 2'd3;

  logic order_present;
  logic report_present;
  logic window_start;

  assign order_present  = ingress_all_order_w4.kind != EVENT_NONE;
  assign report_present = ingress_all_report_w4.kind != EVENT_NONE;
  assign window_start   = ingress_all_phase_q == PHASE_A_FIRST;

  // PENDING VERDICTS
  // The due cycle of every order-lane event is queued at the start of its W+4 round and its
  // decision in its a1 cycle. Decisions come in order, so both queues pop together at the verdict.
  longint unsigned cycle_count;
  longint unsigned due_queue[$];
  verdict_t decision_queue[$];

  logic head_due_present;
  longint unsigned head_due;
  logic head_decision_present;
  verdict_t head_decision;
  longint unsigned order_due_cycle;
  logic arrival_stamp_consistent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      due_queue.delete();
      decision_queue.delete();
    end else begin
      cycle_count <= cycle_count + 1;
      if (verdict_valid && due_queue.size() != 0) void'(due_queue.pop_front());
      if (verdict_valid && decision_queue.size() != 0) void'(decision_queue.pop_front());
      if (window_start && order_present) begin
        due_queue.push_back(order_due_cycle);
      end
      if (eval_all_apply_valid_a1 && !eval_all_apply_report_a1) begin
        decision_queue.push_back('{sequence_number: ingress_all_order_w4.sequence_number,
                                 client_order_id: ingress_all_order_w4.client_order_id,
                                 session: ingress_all_order_w4.session,
                                 reason: eval_all_apply_reason_a1,
                                 accept: eval_all_apply_accept_a1});
      end
    end
  end

  always_comb begin
    head_due_present = due_queue.size() != 0;
    head_due = head_due_present ? due_queue[0] : '0;
    head_decision_present = decision_queue.size() != 0;
    head_decision = head_decision_present ? decision_queue[0] : '0;
  end

  assign order_due_cycle = cycle_count + longint'(VERDICT_LATENCY) - longint'(W4_OFFSET)
                         + longint'(ingress_all_order_w4.arrival_phase);

  // The stamp must be the cycle of the first beat, or the wheel releases at the wrong time.
  assign arrival_stamp_consistent = ingress_all_order_w4.arrival_cycle
      == ingress_all_cycle_q - CYCLE_STAMP_WIDTH'(W4_OFFSET)
      + CYCLE_STAMP_WIDTH'(ingress_all_order_w4.arrival_phase);

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // KNOWN VALUES
  apply_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {eval_all_apply_valid_a0, eval_all_apply_valid_a1, verdict_valid}
  ));

  // VERDICT PER ORDER
  arrival_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start && order_present |-> arrival_stamp_consistent);
  verdict_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> head_due_present && head_decision_present);
  verdict_on_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> head_due == cycle_count);
  verdict_not_missed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_due_present && head_due == cycle_count |-> verdict_valid);
  verdict_not_late_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_due_present |-> head_due >= cycle_count);
  decision_per_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) decision_queue.size() <= due_queue.size());
  verdict_content_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && head_decision_present |->
      verdict_sequence == head_decision.sequence_number
      && verdict_client_order_id == head_decision.client_order_id
      && verdict_session == head_decision.session
      && verdict_accept == head_decision.accept && verdict_reason == head_decision.reason);
  verdict_consistent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_accept == (verdict_reason == REASON_NONE));

  // SUB-SLOTS
  first_cycle_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a0 |->
      ingress_all_phase_q == PHASE_A_FIRST || ingress_all_phase_q == PHASE_B_FIRST);
  second_cycle_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a1 |->
      ingress_all_phase_q == PHASE_A_SECOND || ingress_all_phase_q == PHASE_B_SECOND);
  no_overlap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(eval_all_apply_valid_a0 && eval_all_apply_valid_a1));
  second_follows_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a0 |=> eval_all_apply_valid_a1
      && eval_all_apply_report_a1 == $past(
      eval_all_apply_report_a0
  ) && eval_all_apply_event_a1 == $past(
      eval_all_apply_event_a0
  ));
  second_has_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 eval_all_apply_valid_a1 |-> $past(
      eval_all_apply_valid_a0
  ));

  // EVERY EVENT ONCE, IN ARRIVAL ORDER
  slot_a_used_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start |-> eval_all_apply_valid_a0 == (order_present || report_present));
  slot_b_used_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_all_phase_q == PHASE_B_FIRST |->
      eval_all_apply_valid_a0 == (order_present && report_present));
  slot_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a0 |->
      eval_all_apply_event_a0 == (eval_all_apply_report_a0 ? ingress_all_report_w4
                                                           : ingress_all_order_w4));
  lone_event_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start && order_present != report_present |->
      eval_all_apply_report_a0 == report_present);
  arrival_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start && order_present && report_present |->
      eval_all_apply_report_a0
      == (ingress_all_report_w4.arrival_phase <= ingress_all_order_w4.arrival_phase));
  other_lane_second_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_all_phase_q == PHASE_B_FIRST && eval_all_apply_valid_a0 |->
      eval_all_apply_report_a0 != $past(
      eval_all_apply_report_a0, 2
  ));

  // DECISION
  report_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a1 && eval_all_apply_report_a1 |->
      eval_all_apply_accept_a1 && eval_all_apply_reason_a1 == REASON_NONE);
  order_decision_consistent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_all_apply_valid_a1 && !eval_all_apply_report_a1 |->
      eval_all_apply_accept_a1 == (eval_all_apply_reason_a1 == REASON_NONE));
  // verilator lint_on SYNCASYNCNET

endmodule
