module erd_check_eval_chk
  import erd_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic    [  CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    // Only kinds, types, stamps and verdict fields of the lanes are checked.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t                             ingress_all_order_w4,
    input lane_t                             ingress_all_order_w5,
    // verilator lint_on UNUSEDSIGNAL
    input logic                              eval_otable_accept_l4,
    input logic                              eval_expo_accept_l4,
    input logic                              eval_kill_accept_l4,
    input reason_e                           eval_audit_reason_l5,
    input logic                              verdict_valid,
    input logic                              verdict_accept,
    input logic    [       REASON_WIDTH-1:0] verdict_reason,
    input logic    [SESSION_FIELD_WIDTH-1:0] verdict_session,
    input logic    [         COID_WIDTH-1:0] verdict_client_order_id,
    input logic    [     SEQUENCE_WIDTH-1:0] verdict_sequence,

    // internal
    input logic    [PHASES-1:0] phase_one_hot_q,
    input logic                 static_decide_reject_w4,
    input reason_e              static_decide_reason_w4
);

  // The w4 lanes are loaded four windows after the arrival window.
  localparam int unsigned W4_OFFSET = 4 * PHASES;

  logic window_start;
  logic order_w4;
  logic order_w5;
  logic decision_l5;
  logic static_reject_l4;
  reason_e static_reason_l4;

  assign window_start = phase_one_hot_q[0];
  assign order_w4 = ingress_all_order_w4.kind == EVENT_ORDER;
  assign order_w5 = ingress_all_order_w5.kind == EVENT_ORDER;
  assign decision_l5 = phase_one_hot_q[1] && order_w5;

  // Static result of the round's order, taken at L3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      static_reject_l4 <= 1'b0;
      static_reason_l4 <= REASON_NONE;
    end else if (phase_one_hot_q[3]) begin
      static_reject_l4 <= static_decide_reject_w4;
      static_reason_l4 <= static_decide_reason_w4;
    end
  end

  // PENDING VERDICTS
  // The due cycle of every order is queued at the start of its W+4 round and its decision at L5.
  // Decisions come in order, so both queues pop together at the verdict.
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
      if (window_start && order_w4) due_queue.push_back(order_due_cycle);
      if (decision_l5) begin
        decision_queue.push_back('{sequence_number: ingress_all_order_w5.sequence_number,
                                 client_order_id: ingress_all_order_w5.client_order_id,
                                 session: ingress_all_order_w5.session,
                                 reason: eval_audit_reason_l5, accept: eval_kill_accept_l4});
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

  // REASON BY ORDER TYPE
  function automatic logic loop_reason_allowed(reason_e reason, logic [7:0] order_type);
    logic order_reason;
    logic exposure_reason;
    order_reason = reason == REASON_DUPLICATE || reason == REASON_ORDER_SET_FULL
        || reason == REASON_POSITION_SET_FULL;
    exposure_reason = reason >= REASON_SHORT_SELL_RESTRICTED && reason <= REASON_ACCOUNT_RATE;
    unique case (order_type)
      ORDER_NEW: return order_reason || exposure_reason;
      ORDER_CANCEL: return reason == REASON_UNKNOWN_ORDER || reason == REASON_CANCEL_PENDING;
      ORDER_REPLACE:
      return exposure_reason || reason == REASON_UNKNOWN_ORDER || reason == REASON_CANCEL_PENDING
          || reason == REASON_REPLACE_PENDING;
      default: return 1'b0;
    endcase
  endfunction

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // KNOWN VALUES
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        eval_otable_accept_l4,
        eval_expo_accept_l4,
        eval_kill_accept_l4,
        eval_audit_reason_l5,
        verdict_valid
      }
  ));

  // VERDICT PER ORDER
  arrival_stamp_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start && order_w4 |-> arrival_stamp_consistent);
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

  // DECISION
  // Each consumer copy changes only at the end of L3 and equals the others, and a round without
  // an order accepts nothing.
  copies_equal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      eval_otable_accept_l4 == eval_kill_accept_l4 && eval_expo_accept_l4 == eval_kill_accept_l4);
  decision_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) !phase_one_hot_q[3] |=> $stable(
      eval_kill_accept_l4
  ));
  no_order_no_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_one_hot_q[0] && !order_w5 |-> !eval_kill_accept_l4);
  accept_reason_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_l5 |-> eval_kill_accept_l4 == (eval_audit_reason_l5 == REASON_NONE));
  reason_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) !phase_one_hot_q[0] |=> $stable(
      eval_audit_reason_l5
  ));

  // REASON PRIORITY
  static_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_l5 && static_reject_l4 |-> eval_audit_reason_l5 == static_reason_l4);
  loop_reason_type_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_l5 && !static_reject_l4 && eval_audit_reason_l5 != REASON_NONE
      |-> loop_reason_allowed(
      eval_audit_reason_l5, ingress_all_order_w5.event_type
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
