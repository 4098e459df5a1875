module erd_rate_kill_chk
  import erd_pkg::*;
#(
    localparam int POINTER_WIDTH = OPEN_SET_WIDTH + 1,
    localparam int CREDIT_WIDTH  = $clog2(CANCEL_QUEUE_DEPTH) + 1,
    localparam int REFILL_WIDTH  = TOKEN_WIDTH + 1
) (
    input logic  clk,
    input logic  rst_n,
    // Only kinds, types, sessions and error flags of the lane records are checked.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t ingress_all_order_w2,
    input lane_t ingress_all_order_w4,
    input lane_t ingress_all_order_w5,

    input logic  [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,

    input logic                            regs_kill_write_valid,
    input kill_e                           regs_kill_write_level,
    input logic  [ACCOUNT_FIELD_WIDTH-1:0] regs_kill_write_index,
    input logic                            regs_kill_write_value,
    input logic  [           SESSIONS-1:0] regs_kill_write_mask,
    input logic                            kill_all_global_q,
    input logic  [           SESSIONS-1:0] kill_all_session_q,
    input logic  [           ACCOUNTS-1:0] kill_all_account_q,
    input logic                            kill_regs_walking_q,
    // verilator lint_on UNUSEDSIGNAL

    input logic                                     kill_eval_session_rate_l3,
    input logic [REFILL_WIDTH-1:0]                  kill_expo_refill_l1,
    input logic [    SESSIONS-1:0][  TOD_WIDTH-1:0] session_time_q,
    input logic [    SESSIONS-1:0][TOKEN_WIDTH-1:0] session_level_q,

    input logic                                kill_ingress_visit_valid_q,
    input visit_t                              kill_ingress_visit_q,
    input logic                                kill_walker_visit_taken,
    input logic                                kill_walker_write_taken,
    input logic                                kill_otable_visit_generation_q,
    input logic                                otable_kill_visit_valid_l5,
    input logic                                otable_kill_visit_mark_l5,
    input logic         [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    // Only the keys of the marked entry are checked.
    // verilator lint_off UNUSEDSIGNAL
    input order_entry_t                      otable_kill_visit_entry_l5,
    // verilator lint_on UNUSEDSIGNAL

    input logic         kill_ingress_cancel_valid,
    input order_beat0_t kill_ingress_cancel_record,
    input logic         ingress_kill_cancel_ready,

    // Egress ports of the gate, for the walk's last gate cancel. Only the gate-originated bit of
    // tuser is read.
    input logic                         m_egress_tvalid,
    input logic                         m_egress_tready,
    input logic                         m_egress_tlast,
    // verilator lint_off UNUSEDSIGNAL
    input logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,
    // verilator lint_on UNUSEDSIGNAL

    // internal
    input logic [PHASES-1:0] phase_one_hot_q,
    input logic kill_pin_sync,
    input logic kill_walker_rise,
    input logic [POINTER_WIDTH-1:0] walker_next_q,
    input logic [POINTER_WIDTH-1:0] walker_lap_end_q,
    input logic [VISIT_LEFT_WIDTH-1:0] walker_revisit_count_q,
    input logic walker_active_q,
    input logic walker_start,
    input logic walker_restart,
    input logic walker_rewind,
    input logic [CREDIT_WIDTH-1:0] walker_credit_q,
    input logic [CREDIT_WIDTH-1:0] walker_flight_q,
    input logic cancel_push_ready,
    input logic [CREDIT_WIDTH-1:0] cancel_fill_count,

    // Taken from ingress and the register block, so their grants are seen apart from the
    // walker's own. Only the command and the table id of the access are checked.
    input logic access_taken,
    input logic regs_access_taken,
    input logic visit_taken,
    // verilator lint_off UNUSEDSIGNAL
    input access_t access
    // verilator lint_on UNUSEDSIGNAL
);

  localparam logic [CREDIT_WIDTH-1:0] CREDITS = CREDIT_WIDTH'(CANCEL_QUEUE_DEPTH);

  // A visit taken at the end of window V applies in round V+4 and returns at L5, phase 1 of V+5.
  localparam int VISIT_LATENCY = 4 * PHASES + 2;

  // With egress ready, walking is 0 from 20 cycles after the walk's last visit.
  localparam int WALK_TAIL = 20;
  localparam int TAIL_WIDTH = $clog2(WALK_TAIL + 1);

  // Gate cancels between the walker's queue and egress: the skid buffer's records and one more.
  localparam int UNSHOWN_WIDTH = $clog2(SKID_DEPTH + 1) + 1;

  logic window_end;
  logic visit_result;
  logic visit_mark;
  logic [SESSION_FIELD_WIDTH-1:0] sampled_session_w1;
  logic [SESSION_FIELD_WIDTH-1:0] sampled_session_w2;
  logic [CREDIT_WIDTH+1:0] credit_sum;
  logic write_session_set;
  logic write_session_rise;
  logic write_account_set;
  logic write_global_clear;
  logic [OPEN_SET_WIDTH-1:0] result_set;
  logic [OPEN_SET_WIDTH-1:0] result_step;
  logic [OPEN_SET_WIDTH-1:0] last_result_set_q;
  logic result_seen_q;
  logic fresh_result_q;
  logic fresh_launch_q;
  logic result_live;
  logic [TAIL_WIDTH-1:0] since_launch_q;
  logic open_write_taken;
  logic kill_any_q;
  logic [POINTER_WIDTH-1:0] rearm_lap_end;

  assign window_end = phase_one_hot_q[PHASES-1];
  assign visit_result = phase_one_hot_q[1] && otable_kill_visit_valid_l5;
  assign visit_mark = visit_result && otable_kill_visit_mark_l5;
  assign credit_sum = (CREDIT_WIDTH + 2)'(walker_credit_q) + (CREDIT_WIDTH + 2)'(walker_flight_q)
      + (CREDIT_WIDTH + 2)'(cancel_fill_count);
  assign write_session_set = regs_kill_write_valid && regs_kill_write_level == KILL_SESSION;
  assign write_session_rise = write_session_set
      && (regs_kill_write_mask & ~kill_all_session_q) != '0;
  assign write_account_set = regs_kill_write_valid && regs_kill_write_level == KILL_ACCOUNT
      && regs_kill_write_index < ACCOUNT_FIELD_WIDTH'(ACCOUNTS);
  assign write_global_clear = regs_kill_write_valid && regs_kill_write_level == KILL_GLOBAL
      && !regs_kill_write_value;
  assign result_step = result_set - last_result_set_q;
  assign open_write_taken = access_taken && access.write && access.table_id == TABLE_OPEN_ORDER;

  // A lap that a WRITE starts ends one wrap past the set the walker takes next, or past set 0
  // when no walk runs.
  always_comb begin
    rearm_lap_end = {1'b1, OPEN_SET_WIDTH'(0)};
    if (walker_active_q) rearm_lap_end = walker_next_q ^ {1'b1, OPEN_SET_WIDTH'(0)};
  end

  // verilator lint_off UNUSEDSIGNAL  // only the kind and the reject flags are read
  function automatic logic gate_disabled(lane_t lane);
    return lane.kind == EVENT_ORDER && !lane.framing_error && !lane.bad_field && lane.disabled;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // VISITED SETS
  // Results come back in launch order, so the set of a result is the one taken VISIT_LATENCY
  // cycles before.
  // A result is of a dropped visit when the walker's generation moved on since its launch.
  logic [VISIT_LATENCY-1:0][OPEN_SET_WIDTH-1:0] taken_set_q;
  logic [VISIT_LATENCY-1:0] taken_generation_q;
  logic [VISIT_LATENCY-1:0] taken_q;

  assign result_set = taken_set_q[VISIT_LATENCY-1];
  assign result_live = visit_result
      && taken_generation_q[VISIT_LATENCY-1] == kill_otable_visit_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q            <= '0;
      taken_set_q        <= '0;
      taken_generation_q <= '0;
    end else begin
      taken_q            <= {taken_q[VISIT_LATENCY-2:0], kill_walker_visit_taken};
      taken_set_q        <= {taken_set_q[VISIT_LATENCY-2:0], kill_ingress_visit_q.set};
      taken_generation_q <= {taken_generation_q[VISIT_LATENCY-2:0], kill_ingress_visit_q.generation};
    end
  end

  // WINDOW MODEL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_session_w1 <= '0;
      sampled_session_w2 <= '0;
      last_result_set_q  <= '0;
      since_launch_q     <= '0;
      result_seen_q      <= 1'b0;
      kill_any_q         <= 1'b0;
      fresh_result_q     <= 1'b0;
      fresh_launch_q     <= 1'b0;
    end else begin
      if (phase_one_hot_q[0]) sampled_session_w1 <= ingress_kill_session_q;
      if (window_end) sampled_session_w2 <= sampled_session_w1;
      if (result_live) last_result_set_q <= result_set;
      result_seen_q <= result_seen_q || result_live;
      kill_any_q <= kill_all_global_q || kill_all_session_q != '0 || kill_all_account_q != '0;
      fresh_result_q <= walker_start || (fresh_result_q && !result_live);
      fresh_launch_q <= walker_start || (fresh_launch_q && !kill_walker_visit_taken);
      if (kill_walker_visit_taken || walker_restart) since_launch_q <= '0;
      else if (since_launch_q != TAIL_WIDTH'(WALK_TAIL)) since_launch_q <= since_launch_q + 1'b1;
    end
  end

  // WALK END
  // A gate cancel shows on egress in the first cycle its beat 0 is valid. Egress keeps the order in
  // which the walker's queue let go of its cancels, so while any of them has not shown, the newest
  // one has not.
  logic egress_second_q;
  logic egress_head_waiting_q;
  logic cancel_shown;
  logic cancel_taken;
  logic [UNSHOWN_WIDTH-1:0] cancel_unshown_q;
  logic walk_sent_q;
  logic [TAIL_WIDTH-1:0] since_visit_q;

  assign cancel_shown = m_egress_tvalid && m_egress_tuser[0] && !egress_second_q
      && !egress_head_waiting_q;
  assign cancel_taken = kill_ingress_cancel_valid && ingress_kill_cancel_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_second_q       <= 1'b0;
      egress_head_waiting_q <= 1'b0;
      cancel_unshown_q      <= '0;
      walk_sent_q           <= 1'b0;
      since_visit_q         <= TAIL_WIDTH'(WALK_TAIL);
    end else begin
      if (m_egress_tvalid && m_egress_tready) egress_second_q <= !m_egress_tlast;
      egress_head_waiting_q <= m_egress_tvalid && !m_egress_tready && !egress_second_q;
      cancel_unshown_q <= cancel_unshown_q + UNSHOWN_WIDTH'(cancel_taken)
          - UNSHOWN_WIDTH'(cancel_shown);
      walk_sent_q <= kill_regs_walking_q && (walk_sent_q || cancel_taken);
      if (kill_walker_visit_taken) since_visit_q <= '0;
      else if (since_visit_q != TAIL_WIDTH'(WALK_TAIL)) since_visit_q <= since_visit_q + 1'b1;
    end
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // KNOWN VALUES
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        kill_all_global_q,
        kill_all_session_q,
        kill_all_account_q,
        kill_regs_walking_q,
        kill_eval_session_rate_l3,
        kill_expo_refill_l1,
        kill_ingress_visit_valid_q,
        kill_ingress_cancel_valid
      }
  ));
  visit_set_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ingress_visit_valid_q |-> !$isunknown(
      kill_ingress_visit_q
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

  // NEW KILLS
  session_rise_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_session_rise |-> kill_walker_rise);
  rise_walks_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_walker_rise |=> kill_regs_walking_q);

  // CREDITS
  credit_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) walker_credit_q <= CREDITS);
  credit_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_walker_visit_taken |-> walker_credit_q != '0);
  credit_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_sum == (CREDIT_WIDTH + 2)'(CANCEL_QUEUE_DEPTH));

  // VISITS
  visit_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_walker_visit_taken |-> kill_ingress_visit_valid_q && window_end);
  visit_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_walker_visit_taken == visit_taken);
  write_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_walker_write_taken == open_write_taken);
  access_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) regs_access_taken == access_taken);
  visit_returns_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_result == taken_q[VISIT_LATENCY-1]);
  visit_result_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      otable_kill_visit_mark_l5 && phase_one_hot_q[1] |-> otable_kill_visit_valid_l5);
  visit_result_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_result |-> walker_flight_q != '0);
  visit_result_active_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_result |-> walker_active_q);
  visit_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_visit_valid_q |-> kill_ingress_visit_q.generation == kill_otable_visit_generation_q);
  generation_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_otable_visit_generation_q != $past(
      kill_otable_visit_generation_q
  ) |-> $past(
      phase_one_hot_q[1]
  ));
  dropped_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result && !result_live |-> !otable_kill_visit_mark_l5 && otable_kill_visit_left_l5 == '0);
  rewind_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) walker_rewind |-> result_live);
  left_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_result |-> otable_kill_visit_left_l5 <= VISIT_LEFT_WIDTH'(WAYS));
  revisit_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      walker_rewind |=> walker_revisit_count_q != '0
      && walker_next_q[OPEN_SET_WIDTH-1:0] == $past(result_set) + 1'b1);
  idle_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walker_active_q |-> !kill_ingress_visit_valid_q);

  // VISIT ORDER
  // A walk from idle begins at set 0, and the results of visits that were not dropped move through
  // the sets in ascending order, one set at a time. The queue keeps result order.
  start_set_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_walker_visit_taken && fresh_launch_q |-> kill_ingress_visit_q.set == '0);
  first_result_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_live && fresh_result_q |-> result_set == '0);
  result_ascending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_live && !fresh_result_q && result_seen_q
      |-> result_step == '0 || result_step == OPEN_SET_WIDTH'(1));
  mark_in_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_mark |-> open_set_hash(
      otable_kill_visit_entry_l5.session, otable_kill_visit_entry_l5.client_order_id
  ) == result_set);

  // OPEN-ORDER WRITES
  // A WRITE takes the slot in place of a visit, so the walker launches nothing in its cycle.
  write_rearm_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_write_taken && kill_any_q |-> walker_restart && !kill_walker_visit_taken);
  write_lap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_write_taken && kill_any_q |=> walker_active_q && kill_regs_walking_q
      && walker_lap_end_q == $past(
      rearm_lap_end
  ));
  write_no_kill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_write_taken && !kill_any_q && !kill_walker_rise |-> !walker_restart);

  // WALKING STATUS
  // Walking holds until the walk has ended, every visit has returned and the last gate cancel has
  // left the queue for the egress skid.
  walking_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_regs_walking_q == (walker_active_q || walker_flight_q != '0 || cancel_fill_count != '0));
  walking_cancel_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_cancel_valid |-> kill_regs_walking_q);
  walking_tail_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_launch_q >= TAIL_WIDTH'(WALK_TAIL - 1) && walker_revisit_count_q == '0
      && walker_next_q == walker_lap_end_q && cancel_fill_count == '0 |-> !kill_regs_walking_q);
  walking_fall_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_regs_walking_q && !walker_active_q && !walker_start && cancel_fill_count != '0
      && !(cancel_fill_count == CREDIT_WIDTH'(1) && kill_ingress_cancel_valid
      && ingress_kill_cancel_ready) |=> kill_regs_walking_q);

  // Walking falls by 20 cycles after the last visit's slot, or later only while the walk's last
  // gate cancel has not yet been valid on egress. The bound is checked with egress stalled too,
  // because a cancel cannot be valid on egress before it has left the walker's queue.
  walk_end_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      kill_regs_walking_q
  ) |-> since_visit_q < TAIL_WIDTH'(WALK_TAIL) || (walk_sent_q && cancel_unshown_q != '0));
  cancel_shown_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_shown |-> cancel_unshown_q != '0 || cancel_taken);

  // CANCEL QUEUE
  cancel_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) visit_mark |-> cancel_push_ready);
  cancel_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_ingress_cancel_valid && !ingress_kill_cancel_ready
      |=> kill_ingress_cancel_valid && $stable(
      kill_ingress_cancel_record
  ));

  // BUCKETS
  // The session rate flag is set at the end of L2 and the account refill at the end of L0, and each
  // holds for a whole window.
  session_sample_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_all_order_w2.kind == EVENT_ORDER
      |-> sampled_session_w2 == ingress_all_order_w2.session);
  session_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_eval_session_rate_l3 && phase_one_hot_q[3] |-> ingress_all_order_w4.kind == EVENT_ORDER
      && (ingress_all_order_w4.event_type == ORDER_NEW
      || ingress_all_order_w4.event_type == ORDER_REPLACE)
      && !ingress_all_order_w4.framing_error && !ingress_all_order_w4.bad_field);
  session_flag_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) !phase_one_hot_q[2] |=> $stable(
      kill_eval_session_rate_l3
  ));
  refill_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) !phase_one_hot_q[0] |=> $stable(
      kill_expo_refill_l1
  ));
  refill_malformed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_one_hot_q[1] && (ingress_all_order_w4.kind != EVENT_ORDER
      || ingress_all_order_w4.framing_error || ingress_all_order_w4.bad_field)
      |-> kill_expo_refill_l1 == '0);

  // An order rejected with GATE_DISABLED gets no account refill, and its L4 writes no session
  // bucket, so every session row is unchanged in the next cycle.
  refill_gate_disabled_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_one_hot_q[1] && gate_disabled(
      ingress_all_order_w4
  ) |-> kill_expo_refill_l1 == '0);
  session_gate_disabled_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_one_hot_q[0] && gate_disabled(
      ingress_all_order_w5
  ) |=> $stable(
      session_time_q
  ) && $stable(
      session_level_q
  ));

  // verilator lint_on SYNCASYNCNET

endmodule
