module erd_rate_kill_chk
  import erd_pkg::*;
#(
    localparam int POINTER_WIDTH = OPEN_SET_WIDTH + 1,
    localparam int CREDIT_WIDTH  = $clog2(CANCEL_QUEUE_DEPTH) + 1,
    localparam int REFILL_WIDTH  = TOKEN_WIDTH + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic  [PHASE_WIDTH-1:0] ingress_all_phase_q,
    // Only kinds, sessions and visited sets of the lane records are checked.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t                   ingress_all_order_w2,

    input logic  [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    input logic  [ACCOUNT_FIELD_WIDTH-1:0] ingress_kill_account_q,
    input kill_e                           kill_ingress_killed,

    input logic                            regs_kill_write_valid,
    input kill_e                           regs_kill_write_level,
    input logic  [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index,
    input logic                            regs_kill_write_value,
    input logic  [           SESSIONS-1:0] regs_kill_write_mask,
    input logic                            kill_all_global_q,
    input logic  [           SESSIONS-1:0] kill_all_session_q,
    input logic  [           ACCOUNTS-1:0] kill_all_account_q,
    input logic                            kill_regs_walking_q,

    input logic                     eval_all_apply_valid_a1,
    input logic                     eval_all_apply_report_a1,
    input lane_t                    eval_all_apply_event_a1,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     kill_eval_session_rate_a1,
    input logic  [REFILL_WIDTH-1:0] kill_expo_refill_w4,

    input logic                              kill_ingress_visit_valid,
    input logic         [OPEN_SET_WIDTH-1:0] kill_ingress_visit_set,
    input logic                              ingress_kill_visit_taken,
    input logic                              otable_kill_visit_done_a1,
    input logic                              otable_kill_visit_mark_a1,
    // Only the keys of the marked entry are checked.
    // verilator lint_off UNUSEDSIGNAL
    input order_entry_t                      otable_kill_visit_entry_a1,
    // verilator lint_on UNUSEDSIGNAL

    input logic         kill_ingress_cancel_valid,
    input order_beat0_t kill_ingress_cancel_record,
    input logic         ingress_kill_cancel_ready,

    // internal
    input logic                     kill_pin_sync,
    input logic                     kill_walker_rise,
    input logic [POINTER_WIDTH-1:0] walker_current_q,
    input logic                     walker_active_q,
    input logic                     walker_start,
    input logic [ CREDIT_WIDTH-1:0] walker_credit_q,
    input logic [ CREDIT_WIDTH-1:0] walker_flight_q,
    input logic [ CREDIT_WIDTH-1:0] walker_stale_q,
    input logic                     cancel_push_ready,
    input logic [ CREDIT_WIDTH-1:0] cancel_fill_count
);

  localparam logic [PHASE_WIDTH-1:0] LAST_PHASE = PHASE_WIDTH'(PHASES - 1);
  localparam logic [CREDIT_WIDTH-1:0] CREDITS = CREDIT_WIDTH'(CANCEL_QUEUE_DEPTH);

  logic window_end;
  logic visit_result;
  logic result_in_window_q;
  logic [SESSION_FIELD_WIDTH-1:0] sampled_session_w1;
  logic [SESSION_FIELD_WIDTH-1:0] sampled_session_w2;
  logic [OPEN_SET_WIDTH-1:0] result_set;
  logic [OPEN_SET_WIDTH-1:0] result_step;
  logic [OPEN_SET_WIDTH-1:0] last_result_set_q;
  logic result_seen_q;
  logic fresh_result_q;
  logic fresh_launch_q;
  logic [CREDIT_WIDTH+1:0] credit_sum;
  logic write_session_set;
  logic write_session_rise;
  logic write_account_set;
  logic write_global_clear;

  assign window_end = ingress_all_phase_q == LAST_PHASE;
  assign visit_result = otable_kill_visit_mark_a1 || otable_kill_visit_done_a1;
  assign result_set = eval_all_apply_event_a1.access.row[OPEN_SET_WIDTH-1:0];
  assign result_step = result_set - last_result_set_q;
  assign credit_sum = (CREDIT_WIDTH + 2)'(walker_credit_q) + (CREDIT_WIDTH + 2)'(walker_flight_q)
      + (CREDIT_WIDTH + 2)'(cancel_fill_count);
  assign write_session_set = regs_kill_write_valid && regs_kill_write_level == KILL_SESSION;
  assign write_session_rise = write_session_set
      && (regs_kill_write_mask & ~kill_all_session_q) != '0;
  assign write_account_set = regs_kill_write_valid && regs_kill_write_level == KILL_ACCOUNT
      && regs_kill_write_index < ACCOUNT_FIELD_WIDTH'(ACCOUNTS);
  assign write_global_clear = regs_kill_write_valid && regs_kill_write_level == KILL_GLOBAL
      && !regs_kill_write_value;

  // WINDOW MODEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_in_window_q <= 1'b0;
      sampled_session_w1 <= '0;
      sampled_session_w2 <= '0;
      last_result_set_q  <= '0;
      result_seen_q      <= 1'b0;
      fresh_result_q     <= 1'b0;
      fresh_launch_q     <= 1'b0;
    end else begin
      result_in_window_q <= !window_end && (result_in_window_q || visit_result);
      if (ingress_all_phase_q == '0) sampled_session_w1 <= ingress_kill_session_q;
      if (window_end) sampled_session_w2 <= sampled_session_w1;
      if (visit_result) last_result_set_q <= result_set;
      result_seen_q <= result_seen_q || visit_result;
      fresh_result_q <= walker_start || (fresh_result_q && !(visit_result && walker_stale_q == '0));
      fresh_launch_q <= walker_start || (fresh_launch_q && !ingress_kill_visit_taken);
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // KNOWN VALUES
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        kill_ingress_killed,
        kill_all_global_q,
        kill_all_session_q,
        kill_all_account_q,
        kill_regs_walking_q,
        kill_eval_session_rate_a1,
        kill_expo_refill_w4,
        kill_ingress_visit_valid,
        kill_ingress_cancel_valid
      }
  ));
  visit_set_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ingress_visit_valid |-> !$isunknown(
      kill_ingress_visit_set
  ));
  cancel_record_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ingress_cancel_valid |-> !$isunknown(
      kill_ingress_cancel_record
  ));

  // KILL BITS
  global_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_kill_write_valid && regs_kill_write_level == KILL_GLOBAL
      |=> kill_all_global_q == ($past(
      regs_kill_write_value
  ) || $past(
      kill_pin_sync
  )));
  global_pin_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_pin_sync |=> kill_all_global_q);
  global_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_all_global_q && !write_global_clear |=> kill_all_global_q);
  session_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_session_set |=> kill_all_session_q == $past(
      regs_kill_write_mask
  ));
  account_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_account_set |=> kill_all_account_q[$past(
      regs_kill_write_index[ACCOUNT_INDEX_WIDTH-1:0]
  )] == $past(
      regs_kill_write_value
  ));
  session_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !write_session_set |=> $stable(
      kill_all_session_q
  ));
  account_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) !write_account_set |=> $stable(
      kill_all_account_q
  ));

  // KILL SAMPLE
  killed_global_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_all_global_q |-> kill_ingress_killed == KILL_GLOBAL);
  killed_session_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !kill_all_global_q && ingress_kill_session_q < SESSION_FIELD_WIDTH'(SESSIONS)
      && kill_all_session_q[ingress_kill_session_q[SESSION_INDEX_WIDTH-1:0]]
      |-> kill_ingress_killed == KILL_SESSION);
  killed_none_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_killed == KILL_NONE |-> !kill_all_global_q
      && (ingress_kill_account_q >= ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
      || !kill_all_account_q[ingress_kill_account_q[ACCOUNT_INDEX_WIDTH-1:0]]));
  session_rise_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_session_rise |-> kill_walker_rise);
  rise_walks_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_walker_rise |=> kill_regs_walking_q);

  // CREDITS
  credit_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) walker_credit_q <= CREDITS);
  credit_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_kill_visit_taken |-> walker_credit_q != '0);
  credit_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_sum == (CREDIT_WIDTH + 2)'(CANCEL_QUEUE_DEPTH));
  stale_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) walker_stale_q <= walker_flight_q);

  // VISITS
  visit_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_kill_visit_taken |-> kill_ingress_visit_valid && window_end);
  visit_result_event_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result |-> eval_all_apply_valid_a1 && eval_all_apply_report_a1
      && eval_all_apply_event_a1.kind == EVENT_VISIT);
  visit_result_single_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result |-> !(otable_kill_visit_mark_a1 && otable_kill_visit_done_a1)
      && !result_in_window_q);
  visit_result_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_result |-> walker_flight_q != '0);
  visit_result_set_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result && walker_stale_q == '0 && walker_active_q
      |-> result_set == walker_current_q[OPEN_SET_WIDTH-1:0]);
  visit_current_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_visit_valid |-> kill_ingress_visit_set == walker_current_q[OPEN_SET_WIDTH-1:0]);
  idle_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walker_active_q |-> !kill_ingress_visit_valid);

  // VISIT ORDER
  // A walk from idle begins at set 0, and results move through the sets in ascending order, one
  // set at a time, with stale results on the set just passed. The queue keeps result order.
  start_set_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_kill_visit_taken && fresh_launch_q |-> kill_ingress_visit_set == '0);
  first_result_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result && walker_stale_q == '0 && fresh_result_q |-> result_set == '0);
  stale_result_set_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result && walker_stale_q != '0 && result_seen_q |-> result_set == last_result_set_q);
  result_ascending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result && walker_stale_q == '0 && !fresh_result_q && result_seen_q
      |-> result_step == '0 || result_step == OPEN_SET_WIDTH'(1));
  mark_in_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) otable_kill_visit_mark_a1 |-> open_set_hash(
      otable_kill_visit_entry_a1.session, otable_kill_visit_entry_a1.client_order_id
  ) == result_set);

  // WALKING STATUS
  // Walking holds until the walk has ended, every visit has returned and the last gate cancel has
  // left the queue for the egress skid.
  walking_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_regs_walking_q == (walker_active_q || walker_flight_q != '0 || cancel_fill_count != '0));
  walking_cancel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_cancel_valid |-> kill_regs_walking_q);
  walking_fall_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_regs_walking_q && !walker_active_q && !walker_start && cancel_fill_count != '0
      && !(cancel_fill_count == CREDIT_WIDTH'(1) && kill_ingress_cancel_valid
      && ingress_kill_cancel_ready) |=> kill_regs_walking_q);

  // CANCEL QUEUE
  cancel_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otable_kill_visit_mark_a1 |-> cancel_push_ready);
  cancel_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_cancel_valid && !ingress_kill_cancel_ready
      |=> kill_ingress_cancel_valid && $stable(
      kill_ingress_cancel_record
  ));

  // BUCKETS
  session_sample_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_all_order_w2.kind == EVENT_ORDER
      |-> sampled_session_w2 == ingress_all_order_w2.session);
  session_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_eval_session_rate_a1 |-> eval_all_apply_valid_a1 && !eval_all_apply_report_a1);
  refill_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) !window_end |=> $stable(
      kill_expo_refill_w4
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
