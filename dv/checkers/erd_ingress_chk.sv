module erd_ingress_chk
  import erd_pkg::*;
#(
    localparam int SKID_COUNT_WIDTH = $clog2(SKID_DEPTH) + 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [TOD_WIDTH-1:0] tod_ns,

    input logic                  s_order_tvalid,
    input logic                  s_order_tready,
    input logic [BEAT_WIDTH-1:0] s_order_tdata,
    input logic                  s_order_tlast,

    input logic                  s_report_tvalid,
    input logic                  s_report_tready,
    input logic [BEAT_WIDTH-1:0] s_report_tdata,
    input logic                  s_report_tlast,

    input logic                      s_ref_tvalid,
    input logic                      s_ref_tready,
    input logic [REF_BEAT_WIDTH-1:0] s_ref_tdata,

    input logic                         m_egress_tvalid,
    input logic                         m_egress_tready,
    input logic [       BEAT_WIDTH-1:0] m_egress_tdata,
    input logic                         m_egress_tlast,
    input logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,

    input logic regs_ingress_open_q,
    input logic regs_all_enable_q,

    input logic  [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    input logic  [ACCOUNT_FIELD_WIDTH-1:0] kill_account_q,
    input logic                            kill_all_global_q,
    input logic  [           SESSIONS-1:0] kill_all_session_q,
    input logic  [           ACCOUNTS-1:0] kill_all_account_q,
    input kill_e                           order_killed,

    input logic                         kill_ingress_visit_valid_q,
    input visit_t                       kill_ingress_visit_q,
    input logic                         report_visit_taken,
    input logic                         regs_ingress_access_valid,
    input access_t                      regs_ingress_access,
    input logic                         report_access_taken,

    input logic         kill_ingress_cancel_valid,
    input order_beat0_t kill_ingress_cancel_record,
    input logic         ingress_kill_cancel_ready,

    input logic                        ingress_price_valid_q,
    input ref_beat_t                   ingress_price_beat_q,
    input logic      [  TOD_WIDTH-1:0] ingress_price_tod_q,
    input logic      [PHASE_WIDTH-1:0] ingress_price_phase_q,

    input logic  [      PHASE_WIDTH-1:0] ingress_all_phase_q,
    input logic  [CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    input lane_t                         ingress_all_order_w1,
    input lane_t                         ingress_all_order_w2,
    input lane_t                         ingress_all_order_w3,
    input lane_t                         ingress_all_order_w4,
    input lane_t                         ingress_all_order_w5,
    input lane_t                         ingress_all_report_w1,
    input lane_t                         ingress_all_report_w2,
    input lane_t                         ingress_all_report_w3,
    input lane_t                         ingress_all_report_w4,

    // internal skid push and room
    input logic                        skid_push_valid,
    input logic [SKID_COUNT_WIDTH-1:0] skid_free_count
);

  localparam logic [PHASE_WIDTH-1:0] LAST_PHASE = PHASE_WIDTH'(PHASES - 1);
  localparam logic [SKID_COUNT_WIDTH-1:0] ORDER_BEATS = SKID_COUNT_WIDTH'(2);

  // FRAMING MODEL
  logic order_fire;
  logic order_first;
  logic order_slot_q;
  logic order_expect_q;
  logic report_fire;
  logic ref_fire;
  logic window_end;
  logic order_started_q;
  logic report_started_q;
  logic ref_started_q;
  logic out_of_reset_q;

  assign order_fire = s_order_tvalid && s_order_tready;
  assign order_first = order_fire && !order_slot_q;
  assign report_fire = s_report_tvalid && s_report_tready;
  assign ref_fire = s_ref_tvalid && s_ref_tready;
  assign window_end = ingress_all_phase_q == LAST_PHASE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_slot_q     <= 1'b0;
      order_expect_q   <= 1'b0;
      order_started_q  <= 1'b0;
      report_started_q <= 1'b0;
      ref_started_q    <= 1'b0;
      out_of_reset_q   <= 1'b0;
    end else begin
      order_slot_q     <= order_first;
      order_expect_q   <= order_first && !s_order_tlast;
      order_started_q  <= !window_end && (order_started_q || order_first);
      report_started_q <= !window_end && (report_started_q || report_fire);
      ref_started_q    <= !window_end && (ref_started_q || ref_fire);
      out_of_reset_q   <= 1'b1;
    end
  end

  // EGRESS MODEL
  egress_user_t                      egress_user;
  egress_user_t                      egress_record_user_q;
  logic                              egress_fire;
  logic                              egress_mid_q;
  logic         [SEQUENCE_WIDTH-1:0] egress_client_next_q;
  logic         [SEQUENCE_WIDTH-1:0] egress_cancel_next_q;

  assign egress_user = egress_user_t'(m_egress_tuser);
  assign egress_fire = m_egress_tvalid && m_egress_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_mid_q         <= 1'b0;
      egress_record_user_q <= '0;
      egress_client_next_q <= '0;
      egress_cancel_next_q <= '0;
    end else if (egress_fire) begin
      egress_mid_q         <= !egress_mid_q;
      egress_record_user_q <= egress_user;
      if (egress_mid_q && egress_user.gate_originated) begin
        egress_cancel_next_q <= egress_cancel_next_q + 1'b1;
      end
      if (egress_mid_q && !egress_user.gate_originated) begin
        egress_client_next_q <= egress_client_next_q + 1'b1;
      end
    end
  end

  // PREVIOUS CYCLE
  // Plain copies stand in for $past and $stable so that every property stays one short line.
  /* verilator lint_off UNUSEDSIGNAL */  // only the kill keys of the beat are checked
  order_beat0_t                                               order_beat0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [SESSION_FIELD_WIDTH+ACCOUNT_FIELD_WIDTH-1:0] kill_keys;
  lane_t        [                                        3:0] order_late;
  lane_t        [                                        3:0] report_late;

  logic                                                       order_stall_q;
  logic         [                               BEAT_WIDTH:0] order_input_q;
  logic                                                       report_stall_q;
  logic         [                               BEAT_WIDTH:0] report_input_q;
  logic                                                       ref_stall_q;
  logic         [                         REF_BEAT_WIDTH-1:0] ref_input_q;
  logic                                                       cancel_stall_q;
  order_beat0_t                                               cancel_input_q;
  logic                                                       egress_stall_q;
  logic         [             BEAT_WIDTH+EGRESS_USER_WIDTH:0] egress_output_q;
  logic         [                      CYCLE_STAMP_WIDTH-1:0] cycle_q;
  logic         [                            PHASE_WIDTH-1:0] phase_q;
  logic                                                       order_first_q;
  logic         [SESSION_FIELD_WIDTH+ACCOUNT_FIELD_WIDTH-1:0] kill_keys_q;
  logic                                                       visit_taken_q;
  visit_t                                                     visit_q;
  logic                                                       access_taken_q;
  access_t                                                    access_q;
  lane_t                                                      order_w1_q;
  lane_t        [                                        3:0] order_late_q;
  lane_t        [                                        3:0] report_late_q;
  logic                                                       ref_fire_q;
  logic         [                              TOD_WIDTH-1:0] tod_q;

  assign order_beat0 = order_beat0_t'(s_order_tdata);
  assign kill_keys = {order_beat0.session, order_beat0.account};
  assign order_late = {
    ingress_all_order_w2, ingress_all_order_w3, ingress_all_order_w4, ingress_all_order_w5
  };
  assign report_late = {
    ingress_all_report_w1, ingress_all_report_w2, ingress_all_report_w3, ingress_all_report_w4
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_stall_q  <= 1'b0;
      report_stall_q <= 1'b0;
      ref_stall_q    <= 1'b0;
      cancel_stall_q <= 1'b0;
      egress_stall_q <= 1'b0;
      order_first_q  <= 1'b0;
      visit_taken_q  <= 1'b0;
      access_taken_q <= 1'b0;
      ref_fire_q     <= 1'b0;
    end else begin
      order_stall_q  <= s_order_tvalid && !s_order_tready;
      report_stall_q <= s_report_tvalid && !s_report_tready;
      ref_stall_q    <= s_ref_tvalid && !s_ref_tready;
      cancel_stall_q <= kill_ingress_cancel_valid && !ingress_kill_cancel_ready;
      egress_stall_q <= m_egress_tvalid && !m_egress_tready;
      order_first_q  <= order_first;
      visit_taken_q  <= report_visit_taken;
      access_taken_q <= report_access_taken;
      ref_fire_q     <= ref_fire;
    end
  end

  always_ff @(posedge clk) begin
    order_input_q   <= {s_order_tlast, s_order_tdata};
    report_input_q  <= {s_report_tlast, s_report_tdata};
    ref_input_q     <= s_ref_tdata;
    cancel_input_q  <= kill_ingress_cancel_record;
    egress_output_q <= {m_egress_tuser, m_egress_tlast, m_egress_tdata};
    cycle_q         <= ingress_all_cycle_q;
    phase_q         <= ingress_all_phase_q;
    kill_keys_q     <= kill_keys;
    visit_q         <= kill_ingress_visit_q;
    access_q        <= regs_ingress_access;
    order_w1_q      <= ingress_all_order_w1;
    order_late_q    <= order_late;
    report_late_q   <= report_late;
    tod_q           <= tod_ns;
  end

  // KNOWN VALUES
  logic inputs_known;
  logic outputs_known;
  logic order_data_known;
  logic report_data_known;
  logic egress_data_known;
  logic kill_known;

  assign inputs_known = !$isunknown(
      {
        s_order_tvalid,
        s_report_tvalid,
        s_ref_tvalid,
        m_egress_tready,
        kill_ingress_cancel_valid,
        kill_ingress_visit_valid_q,
        regs_ingress_access_valid,
        regs_ingress_open_q,
        regs_all_enable_q
      }
  );
  assign outputs_known = !$isunknown(
      {
        s_order_tready,
        s_report_tready,
        s_ref_tready,
        m_egress_tvalid,
        report_visit_taken,
        report_access_taken,
        ingress_kill_cancel_ready,
        ingress_price_valid_q,
        ingress_kill_session_q,
        kill_account_q
      }
  );
  assign order_data_known = !$isunknown({s_order_tdata, s_order_tlast});
  assign report_data_known = !$isunknown({s_report_tdata, s_report_tlast});
  assign egress_data_known = !$isunknown({m_egress_tdata, m_egress_tlast, m_egress_tuser});
  assign kill_known = !$isunknown(order_killed);

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock
  inputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) inputs_known);
  outputs_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) outputs_known);
  order_data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_order_tvalid |-> order_data_known);
  report_data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_report_tvalid |-> report_data_known);
  egress_data_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_egress_tvalid |-> egress_data_known);
  kill_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) kill_known);

  // SCHEDULE
  first_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_of_reset_q |-> ingress_all_cycle_q == '0);
  cycle_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> ingress_all_cycle_q == cycle_q + 1'b1);
  phase_slice_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_all_phase_q == ingress_all_cycle_q[PHASE_WIDTH-1:0]);

  // INPUT HANDSHAKES
  order_input_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_stall_q |-> s_order_tvalid && {s_order_tlast, s_order_tdata} == order_input_q);
  report_input_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_stall_q |-> s_report_tvalid && {s_report_tlast, s_report_tdata} == report_input_q);
  ref_input_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_stall_q |-> s_ref_tvalid && s_ref_tdata == ref_input_q);
  cancel_input_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_stall_q |-> kill_ingress_cancel_valid && kill_ingress_cancel_record == cancel_input_q);

  // READY IN RESET AND INIT
  // Checked from the second sampled cycle of a reset, because flops that start in their reset
  // state see no reset edge in simulation and only clear at the first clock.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) reset_seen_q <= !rst_n;
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n && reset_seen_q
      |-> !s_order_tready && !s_report_tready && !s_ref_tready);
  ready_first_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_of_reset_q |-> !s_order_tready && !s_report_tready && !s_ref_tready);
  ready_in_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_ingress_open_q |-> !s_order_tready && !s_report_tready && !s_ref_tready);

  // WINDOW PACING
  order_one_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_first |-> !order_started_q);
  report_one_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) report_fire |-> !report_started_q);
  ref_one_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) ref_fire |-> !ref_started_q);
  order_second_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_expect_q && regs_ingress_open_q |-> s_order_tready);
  order_one_beat_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_slot_q && !order_expect_q |-> !s_order_tready);
  order_after_start_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_started_q && !order_slot_q |-> !s_order_tready);

  // Pacing and room are the only reasons to hold off a first beat.
  order_room_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && regs_ingress_open_q && !order_slot_q && !order_started_q
      && skid_free_count >= ORDER_BEATS |-> s_order_tready);
  order_ready_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_order_tready && !order_slot_q |-> skid_free_count >= ORDER_BEATS);
  report_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && regs_ingress_open_q && !report_started_q |-> s_report_tready);
  ref_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && regs_ingress_open_q && !ref_started_q |-> s_ref_tready);

  // SKID
  skid_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_push_valid |-> skid_free_count != '0);
  skid_count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_free_count <= SKID_COUNT_WIDTH'(SKID_DEPTH));
  skid_push_pattern_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_push_valid == (order_first || order_slot_q));

  // EGRESS
  egress_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_stall_q |-> m_egress_tvalid
      && {m_egress_tuser, m_egress_tlast, m_egress_tdata} == egress_output_q);
  egress_first_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_fire && !egress_mid_q |-> !m_egress_tlast);
  egress_second_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_fire && egress_mid_q |-> m_egress_tlast && egress_user == egress_record_user_q);
  egress_client_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_fire && !egress_mid_q && !egress_user.gate_originated
      |-> egress_user.sequence_number == egress_client_next_q);
  egress_cancel_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_fire && !egress_mid_q && egress_user.gate_originated
      |-> egress_user.sequence_number == egress_cancel_next_q);
  egress_cancel_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_fire && egress_mid_q && egress_user.gate_originated |-> m_egress_tdata == '0);

  // KILL SAMPLING
  kill_sample_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_first_q |-> {ingress_kill_session_q, kill_account_q} == kill_keys_q);
  killed_global_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_all_global_q |-> order_killed == KILL_GLOBAL);
  killed_session_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !kill_all_global_q && ingress_kill_session_q < SESSION_FIELD_WIDTH'(SESSIONS)
      && kill_all_session_q[ingress_kill_session_q[SESSION_INDEX_WIDTH-1:0]]
      |-> order_killed == KILL_SESSION);
  killed_none_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_killed == KILL_NONE |-> !kill_all_global_q
      && (kill_account_q >= ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
      || !kill_all_account_q[kill_account_q[ACCOUNT_INDEX_WIDTH-1:0]]));

  // FILL-INS
  visit_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_visit_taken |-> window_end && kill_ingress_visit_valid_q
      && !regs_ingress_access_valid && regs_ingress_open_q && !report_started_q && !report_fire);
  access_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_access_taken |-> window_end && regs_ingress_access_valid && regs_ingress_open_q
      && !report_started_q && !report_fire);
  access_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_end && regs_ingress_access_valid && regs_ingress_open_q && !report_started_q
      && !report_fire |-> report_access_taken);
  visit_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_end && kill_ingress_visit_valid_q && !regs_ingress_access_valid && regs_ingress_open_q
      && !report_started_q && !report_fire |-> report_visit_taken);
  visit_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      visit_taken_q |-> ingress_all_report_w1.kind == EVENT_VISIT
      && ingress_all_report_w1.access.row == 24'(visit_q.set)
      && ingress_all_report_w1.visit_generation == visit_q.generation);
  access_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      access_taken_q |-> ingress_all_report_w1.kind == EVENT_ACCESS
      && ingress_all_report_w1.access == access_q);

  // LANES
  // Loaded at the last phase; the beat-1 fields of w1 may also change at the end of phase 0.
  lanes_steady_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && phase_q != LAST_PHASE
      |-> order_late == order_late_q && report_late == report_late_q);
  order_w1_steady_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && phase_q != LAST_PHASE && phase_q != '0
      |-> ingress_all_order_w1 == order_w1_q);
  order_shift_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && phase_q == LAST_PHASE |-> order_late == {order_w1_q, order_late_q[3:1]});
  report_shift_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && phase_q == LAST_PHASE |-> report_late[2:0] == report_late_q[3:1]);

  // REFERENCE PRICE
  price_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q |-> ingress_price_valid_q == ref_fire_q);
  price_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_fire_q |-> ingress_price_beat_q == ref_input_q && ingress_price_tod_q == tod_q
      && ingress_price_phase_q == phase_q);

  // verilator lint_on SYNCASYNCNET

endmodule
