module erd_cover
  import erd_pkg::*;
#(
    localparam int SKID_COUNT_WIDTH = $clog2(SKID_DEPTH) + 1,
    localparam int LEVEL_SUM_WIDTH  = TOKEN_WIDTH + 2,
    localparam int REFUSAL_WIDTH    = $clog2(ACCESS_WAIT_WINDOWS) + 1
) (
    // verilator lint_off UNUSEDSIGNAL  // each cover reads only a few fields of a record
    input logic                 clk,
    input logic                 rst_n,
    input logic                 gate_rst_n,
    input logic [TOD_WIDTH-1:0] tod_ns,
    input logic                 kill_pin,

    // PORTS
    input logic                         s_order_tvalid,
    input logic                         s_order_tready,
    input logic [       BEAT_WIDTH-1:0] s_order_tdata,
    input logic                         s_order_tlast,
    input logic                         s_report_tvalid,
    input logic                         s_report_tready,
    input logic [       BEAT_WIDTH-1:0] s_report_tdata,
    input logic                         s_report_tlast,
    input logic                         s_ref_tvalid,
    input logic                         s_ref_tready,
    input logic [   REF_BEAT_WIDTH-1:0] s_ref_tdata,
    input logic                         m_egress_tvalid,
    input logic                         m_egress_tready,
    input logic                         m_egress_tlast,
    input logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,
    input logic                         verdict_valid,
    input logic                         verdict_accept,
    input logic [     REASON_WIDTH-1:0] verdict_reason,
    input logic                         m_audit_tvalid,
    input logic                         m_audit_tready,
    input logic [       BEAT_WIDTH-1:0] m_audit_tdata,
    input logic                         m_audit_tlast,
    input logic                         s_axil_awvalid,
    input logic                         s_axil_awready,
    input logic                         s_axil_arvalid,
    input logic                         s_axil_arready,
    input logic                         s_axil_bvalid,
    input logic [                  1:0] s_axil_bresp,

    // LANES
    input logic  [PHASE_WIDTH-1:0] ingress_all_phase_q,
    input lane_t                   ingress_all_order_w1,
    input lane_t                   ingress_all_order_w2,
    input lane_t                   ingress_all_order_w3,
    input lane_t                   ingress_all_order_w4,
    input lane_t                   ingress_all_order_w5,
    input lane_t                   ingress_all_report_w1,
    input lane_t                   ingress_all_report_w2,
    input lane_t                   ingress_all_report_w3,
    input lane_t                   ingress_all_report_w4,

    // LOOP RESULTS
    input logic eval_kill_accept_l4,
    input logic otable_audit_report_hit_l5,
    input logic otable_audit_overfill_l5,
    input logic otable_kill_visit_mark_l5,
    input logic [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input logic otable_kill_rewalk_l5,
    input logic kill_otable_visit_generation_q,

    // CONTROL
    input logic                              regs_ingress_open_q,
    input logic                              regs_ingress_access_valid,
    input logic                              access_taken,
    input logic            [EPOCH_WIDTH-1:0] regs_all_epoch_q,
    input table_request_t                    regs_tables_request,
    input table_reply_t                      tables_regs_reply_q,
    input logic                              draining,

    // KILL
    input logic                 kill_all_global_q,
    input logic  [SESSIONS-1:0] kill_all_session_q,
    input logic  [ACCOUNTS-1:0] kill_all_account_q,
    input kill_e                order_killed,
    input logic                 regs_kill_write_valid,
    input kill_e                regs_kill_write_level,
    input logic                 regs_kill_write_value,
    input logic  [SESSIONS-1:0] regs_kill_write_mask,
    input logic                 kill_regs_walking_q,
    input logic                 kill_walker_visit_taken,
    input logic                 kill_ingress_cancel_valid,
    input logic                 ingress_kill_cancel_ready,

    // UNIT INTERNALS
    input logic [SKID_COUNT_WIDTH-1:0] skid_free_count,
    input logic                        audit_record_drop,
    input logic [     TOKEN_WIDTH-1:0] session_level_kept,
    input logic [ LEVEL_SUM_WIDTH-1:0] session_level_sum_l2,
    input logic [ LEVEL_SUM_WIDTH-1:0] session_level_cap_l2,
    input logic [       TOD_WIDTH-1:0] refill_minuend,
    input logic [       TOD_WIDTH-1:0] refill_subtrahend,
    input logic [       TOD_WIDTH-1:0] refill_elapsed,
    input logic                        account_bucket_checked_l1,
    input logic                        account_bucket_writes_l1,
    input logic [     TOKEN_WIDTH-1:0] account_level_kept_l1
);

  localparam logic [TOKEN_WIDTH-1:0] ONE_TOKEN = TOKEN_WIDTH'(1) << TOKEN_FRACTION_WIDTH;
  localparam int unsigned FULL_RATE_WINDOWS = 16;
  localparam int unsigned RUN_WIDTH = 5;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;
  localparam int unsigned WALK_TAIL = 20;  // cycles from the last visit's slot to the walk's end
  localparam int TAIL_WIDTH = $clog2(WALK_TAIL + 1);

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock
  default clocking @(posedge clk);
  endclocking

  default disable iff (!gate_rst_n);

  // PORT DECODE
  order_beat0_t order_beat0;
  report_beat_t report_beat;
  ref_beat_t ref_beat;
  egress_user_t egress_user;
  audit_record_t audit_head;
  logic order_fire;
  logic order_first_fire;
  logic order_slot_q;
  logic order_expect_q;
  logic report_fire;
  logic ref_fire;
  logic window_end;
  logic window_start;

  assign order_beat0 = order_beat0_t'(s_order_tdata);
  assign report_beat = report_beat_t'(s_report_tdata);
  assign ref_beat = ref_beat_t'(s_ref_tdata);
  assign egress_user = egress_user_t'(m_egress_tuser);
  assign audit_head = audit_record_t'({BEAT_WIDTH'(0), m_audit_tdata});

  assign order_fire = s_order_tvalid && s_order_tready;
  assign order_first_fire = order_fire && !order_slot_q;
  assign report_fire = s_report_tvalid && s_report_tready;
  assign ref_fire = s_ref_tvalid && s_ref_tready;
  assign window_end = ingress_all_phase_q == PHASE_REPORT_WRITE;
  assign window_start = ingress_all_phase_q == PHASE_ORDER_READ;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) begin
      order_slot_q   <= 1'b0;
      order_expect_q <= 1'b0;
    end else begin
      order_slot_q   <= order_first_fire;
      order_expect_q <= order_first_fire && !s_order_tlast;
    end
  end

  // AUDIT RECORD HEAD
  logic audit_first_q;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) audit_first_q <= 1'b1;
    else if (m_audit_tvalid && m_audit_tready) audit_first_q <= m_audit_tlast;
  end

  // LANE HELPERS
  function automatic logic well_formed(lane_t lane, event_kind_e kind);
    return lane.kind == kind && !lane.framing_error && !lane.bad_field;
  endfunction

  function automatic logic same_order(lane_t report, lane_t order);
    return report.session == order.session && report.client_order_id == order.client_order_id;
  endfunction

  function automatic logic is_fill(lane_t report);
    return report.event_type == REPORT_PARTIAL_FILL || report.event_type == REPORT_FULL_FILL;
  endfunction

  logic order_w4;
  logic order_w5;
  logic report_w4;
  logic report_first_w4;
  logic lanes_busy;

  assign order_w4 = well_formed(ingress_all_order_w4, EVENT_ORDER);
  assign order_w5 = well_formed(ingress_all_order_w5, EVENT_ORDER);
  assign report_w4 = well_formed(ingress_all_report_w4, EVENT_REPORT);
  assign report_first_w4 = ingress_all_report_w4.arrival_phase
      <= ingress_all_order_w4.arrival_phase;
  assign lanes_busy = ingress_all_order_w1.kind != EVENT_NONE
      || ingress_all_order_w2.kind != EVENT_NONE || ingress_all_order_w3.kind != EVENT_NONE
      || ingress_all_order_w4.kind != EVENT_NONE || ingress_all_order_w5.kind != EVENT_NONE
      || ingress_all_report_w1.kind != EVENT_NONE || ingress_all_report_w2.kind != EVENT_NONE
      || ingress_all_report_w3.kind != EVENT_NONE || ingress_all_report_w4.kind != EVENT_NONE;

  // APPLIED REPORTS
  // Loop results of round W+4 come at L5, phase 1 of W+5, when the report lane has moved on.
  lane_t report_w5_lane;
  logic  result_l5;
  logic  report_l5;
  logic  report_hit_l5;
  logic  order_decide_l5;

  always_ff @(posedge clk) begin
    if (window_end) report_w5_lane <= ingress_all_report_w4;
  end

  assign result_l5 = ingress_all_phase_q == PHASE_REPORT_READ;
  assign report_l5 = result_l5 && well_formed(report_w5_lane, EVENT_REPORT);
  assign report_hit_l5 = report_l5 && otable_audit_report_hit_l5;
  assign order_decide_l5 = result_l5 && ingress_all_order_w5.kind == EVENT_ORDER;

  function automatic logic answered(report_type_e report_type, order_type_e request);
    return report_hit_l5 && report_w5_lane.event_type == report_type
        && report_w5_lane.request == request;
  endfunction

  function automatic logic applied(report_type_e report_type);
    return report_hit_l5 && report_w5_lane.event_type == report_type;
  endfunction

  // FULL-RATE RUN
  // Counts windows in a row that took an order first beat and a report.
  logic window_order_q;
  logic window_report_q;
  logic window_order;
  logic window_report;
  logic [RUN_WIDTH-1:0] full_run_q;

  assign window_order  = window_order_q || order_first_fire;
  assign window_report = window_report_q || report_fire;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) begin
      window_order_q  <= 1'b0;
      window_report_q <= 1'b0;
      full_run_q      <= '0;
    end else if (window_end) begin
      window_order_q  <= 1'b0;
      window_report_q <= 1'b0;
      if (!window_order || !window_report) full_run_q <= '0;
      else if (full_run_q != '1) full_run_q <= full_run_q + 1'b1;
    end else begin
      window_order_q  <= window_order;
      window_report_q <= window_report;
    end
  end

  // DECIDED ORDERS OF THE LAST THREE WINDOWS
  // An order's decision is seen at L5, at most once per window.
  typedef struct packed {
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic accept;
    logic valid;
  } decided_t;

  decided_t decided_now;
  decided_t decided_window_q;
  decided_t decided_window;
  decided_t [2:0] decided_history_q;

  always_comb begin
    decided_now.instrument = ingress_all_order_w5.instrument;
    decided_now.account = ingress_all_order_w5.account;
    decided_now.accept = eval_kill_accept_l4;
    decided_now.valid = order_decide_l5 && well_formed(ingress_all_order_w5, EVENT_ORDER);
  end

  assign decided_window = decided_now.valid ? decided_now : decided_window_q;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) begin
      decided_window_q  <= '0;
      decided_history_q <= '0;
    end else if (window_end) begin
      decided_window_q  <= '0;
      decided_history_q <= {decided_history_q[1:0], decided_window};
    end else begin
      decided_window_q <= decided_window;
    end
  end

  logic position_middle_rejected;

  assign position_middle_rejected = decided_history_q[0].valid && decided_history_q[1].valid
      && decided_history_q[2].valid && decided_history_q[2].accept && !decided_history_q[1].accept
      && decided_history_q[0].account == decided_history_q[1].account
      && decided_history_q[1].account == decided_history_q[2].account
      && decided_history_q[0].instrument == decided_history_q[1].instrument
      && decided_history_q[1].instrument == decided_history_q[2].instrument;

  // KILL STATE
  logic kill_any;
  logic kill_new;
  logic kill_cleared;
  logic kill_global_before_q;
  logic [SESSIONS-1:0] kill_session_before_q;
  logic [ACCOUNTS-1:0] kill_account_before_q;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) begin
      kill_global_before_q  <= 1'b0;
      kill_session_before_q <= '0;
      kill_account_before_q <= '0;
    end else begin
      kill_global_before_q  <= kill_all_global_q;
      kill_session_before_q <= kill_all_session_q;
      kill_account_before_q <= kill_all_account_q;
    end
  end

  assign kill_any = kill_all_global_q || kill_all_session_q != '0 || kill_all_account_q != '0;
  assign kill_new = (kill_all_global_q && !kill_global_before_q)
      || (kill_all_session_q & ~kill_session_before_q) != '0
      || (kill_all_account_q & ~kill_account_before_q) != '0;
  assign kill_cleared = (!kill_all_global_q && kill_global_before_q)
      || (~kill_all_session_q & kill_session_before_q) != '0
      || (~kill_all_account_q & kill_account_before_q) != '0;

  // STATE TABLE ACCESS WAIT
  // Counts the windows whose idle-slot offer an access lost since it began waiting.
  logic access_refused;
  logic [REFUSAL_WIDTH-1:0] access_refusals_q;

  assign access_refused = regs_ingress_access_valid && window_end && !access_taken;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) access_refusals_q <= '0;
    else if (!regs_ingress_access_valid || access_taken) access_refusals_q <= '0;
    else if (access_refused) access_refusals_q <= access_refusals_q + 1'b1;
  end

  // WALK MARKS
  // Marks come back at L5 with the visited set in the report lane record of the round.
  logic visit_mark_l5;
  logic [OPEN_SET_WIDTH-1:0] visit_set_l5;
  logic walk_marked_q;
  logic walk_extended_q;
  logic [OPEN_SET_WIDTH-1:0] walk_first_set_q;
  logic [OPEN_SET_WIDTH-1:0] walk_last_set_q;

  assign visit_mark_l5 = result_l5 && otable_kill_visit_mark_l5
      && report_w5_lane.kind == EVENT_VISIT;
  assign visit_set_l5 = report_w5_lane.access.row[OPEN_SET_WIDTH-1:0];

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) begin
      walk_marked_q    <= 1'b0;
      walk_extended_q  <= 1'b0;
      walk_first_set_q <= '0;
      walk_last_set_q  <= '0;
    end else if (!kill_regs_walking_q) begin
      walk_marked_q   <= 1'b0;
      walk_extended_q <= 1'b0;
    end else begin
      if (kill_new) walk_extended_q <= 1'b1;
      if (visit_mark_l5) begin
        walk_marked_q   <= 1'b1;
        walk_last_set_q <= visit_set_l5;
        if (!walk_marked_q) walk_first_set_q <= visit_set_l5;
      end
    end
  end

  // DROPPED VISIT BESIDE TRAFFIC
  // Keeps the set of the last round's report when it hit an entry, for the round of the next visit.
  logic report_hit_before_q;
  logic [OPEN_SET_WIDTH-1:0] report_set_before_q;
  logic visit_dropped_l5;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) begin
      report_hit_before_q <= 1'b0;
      report_set_before_q <= '0;
    end else if (result_l5) begin
      report_hit_before_q <= report_hit_l5;
      report_set_before_q <= open_set_hash(
          SESSION_INDEX_WIDTH'(report_w5_lane.session), report_w5_lane.client_order_id
      );
    end
  end

  assign visit_dropped_l5 = result_l5 && report_w5_lane.kind == EVENT_VISIT
      && report_w5_lane.visit_generation != kill_otable_visit_generation_q;

  // WALK END
  logic [TAIL_WIDTH-1:0] since_visit_q;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) since_visit_q <= TAIL_WIDTH'(WALK_TAIL);
    else if (kill_walker_visit_taken) since_visit_q <= '0;
    else if (since_visit_q != TAIL_WIDTH'(WALK_TAIL)) since_visit_q <= since_visit_q + 1'b1;
  end

  // TIME OF DAY
  // A wrap moves forward by less than 2^63 modulo 2^64. A larger move is a step back.
  logic [TOD_WIDTH-1:0] tod_before_q;
  logic [TOD_WIDTH-1:0] tod_step;
  logic tod_wrap;

  always_ff @(posedge clk) tod_before_q <= tod_ns;

  assign tod_step = tod_ns - tod_before_q;
  assign tod_wrap = tod_ns < tod_before_q && !tod_step[TOD_WIDTH-1];

  // FIRST CYCLES AFTER RESET
  logic register_open_q;
  logic register_first;

  assign register_first = (s_axil_awready || s_axil_arready) && !register_open_q;

  always_ff @(posedge clk or negedge gate_rst_n) begin
    if (!gate_rst_n) register_open_q <= 1'b0;
    else if (s_axil_awready || s_axil_arready) register_open_q <= 1'b1;
  end

  // VERDICTS
  cover_verdict_accept :
  cover property (verdict_valid && verdict_accept);
  cover_reason_framing :
  cover property (verdict_valid && verdict_reason == REASON_FRAMING);
  cover_reason_bad_field :
  cover property (verdict_valid && verdict_reason == REASON_BAD_FIELD);
  cover_reason_gate_disabled :
  cover property (verdict_valid && verdict_reason == REASON_GATE_DISABLED);
  cover_reason_unknown_session :
  cover property (verdict_valid && verdict_reason == REASON_UNKNOWN_SESSION);
  cover_reason_unknown_account :
  cover property (verdict_valid && verdict_reason == REASON_UNKNOWN_ACCOUNT);
  cover_reason_unknown_instrument :
  cover property (verdict_valid && verdict_reason == REASON_UNKNOWN_INSTRUMENT);
  cover_reason_kill_global :
  cover property (verdict_valid && verdict_reason == REASON_KILL_GLOBAL);
  cover_reason_kill_session :
  cover property (verdict_valid && verdict_reason == REASON_KILL_SESSION);
  cover_reason_kill_account :
  cover property (verdict_valid && verdict_reason == REASON_KILL_ACCOUNT);
  cover_reason_bad_quantity :
  cover property (verdict_valid && verdict_reason == REASON_BAD_QUANTITY);
  cover_reason_max_quantity :
  cover property (verdict_valid && verdict_reason == REASON_MAX_QUANTITY);
  cover_reason_max_notional :
  cover property (verdict_valid && verdict_reason == REASON_MAX_NOTIONAL);
  cover_reason_tick :
  cover property (verdict_valid && verdict_reason == REASON_TICK);
  cover_reason_lot :
  cover property (verdict_valid && verdict_reason == REASON_LOT);
  cover_reason_restricted :
  cover property (verdict_valid && verdict_reason == REASON_RESTRICTED);
  cover_reason_ref_missing :
  cover property (verdict_valid && verdict_reason == REASON_REF_MISSING);
  cover_reason_ref_stale :
  cover property (verdict_valid && verdict_reason == REASON_REF_STALE);
  cover_reason_collar :
  cover property (verdict_valid && verdict_reason == REASON_COLLAR);
  cover_reason_duplicate :
  cover property (verdict_valid && verdict_reason == REASON_DUPLICATE);
  cover_reason_unknown_order :
  cover property (verdict_valid && verdict_reason == REASON_UNKNOWN_ORDER);
  cover_reason_cancel_pending :
  cover property (verdict_valid && verdict_reason == REASON_CANCEL_PENDING);
  cover_reason_replace_pending :
  cover property (verdict_valid && verdict_reason == REASON_REPLACE_PENDING);
  cover_reason_order_set_full :
  cover property (verdict_valid && verdict_reason == REASON_ORDER_SET_FULL);
  cover_reason_position_set_full :
  cover property (verdict_valid && verdict_reason == REASON_POSITION_SET_FULL);
  cover_reason_short_sell_restricted :
  cover property (verdict_valid && verdict_reason == REASON_SHORT_SELL_RESTRICTED);
  cover_reason_long_limit :
  cover property (verdict_valid && verdict_reason == REASON_LONG_LIMIT);
  cover_reason_short_limit :
  cover property (verdict_valid && verdict_reason == REASON_SHORT_LIMIT);
  cover_reason_credit_overflow :
  cover property (verdict_valid && verdict_reason == REASON_CREDIT_OVERFLOW);
  cover_reason_credit_limit :
  cover property (verdict_valid && verdict_reason == REASON_CREDIT_LIMIT);
  cover_reason_session_rate :
  cover property (verdict_valid && verdict_reason == REASON_SESSION_RATE);
  cover_reason_account_rate :
  cover property (verdict_valid && verdict_reason == REASON_ACCOUNT_RATE);

  cover_verdict_egress_stalled :
  cover property (verdict_valid && m_egress_tvalid && !m_egress_tready);
  cover_verdict_audit_stalled :
  cover property (verdict_valid && m_audit_tvalid && !m_audit_tready);
  cover_verdict_at_commit :
  cover property (verdict_valid && regs_tables_request.commit);
  cover_verdict_during_walk :
  cover property (verdict_valid && kill_regs_walking_q);

  // INGRESS AND EGRESS
  cover_order_report_same_cycle :
  cover property (order_first_fire && report_fire);
  cover_order_last_phase :
  cover property (order_first_fire && window_end);
  cover_full_rate_run :
  cover property (window_end && full_run_q == RUN_WIDTH'(FULL_RATE_WINDOWS));
  cover_skid_full :
  cover property (skid_free_count == '0);
  cover_gate_cancel_egress :
  cover property (m_egress_tvalid && m_egress_tready && egress_user.gate_originated);
  cover_gate_cancel_waiting :
  cover property (kill_ingress_cancel_valid && !ingress_kill_cancel_ready);

  // FRAMING
  cover_order_one_beat :
  cover property (order_first_fire && s_order_tlast);
  cover_order_truncated :
  cover property (order_expect_q && !s_order_tvalid);
  cover_order_second_without_last :
  cover property (order_expect_q && order_fire && !s_order_tlast);
  cover_order_wrong_kind :
  cover property (order_first_fire && order_beat0.kind != KIND_ORDER);
  cover_report_framing :
  cover property (report_fire && (report_beat.kind != KIND_REPORT || !s_report_tlast));
  cover_report_bad_field :
  cover property (report_fire && (report_beat.report_type > REPORT_UNSOLICITED
      || report_beat.request > ORDER_REPLACE));

  // REFERENCE PRICES
  cover_reference_with_order :
  cover property (ref_fire && order_first_fire && ref_beat.instrument == order_beat0.instrument);
  cover_reference_before_order :
  cover property (ref_fire ##1 order_first_fire && $past(
      ref_beat.instrument
  ) == order_beat0.instrument);
  cover_reference_clear :
  cover property (ref_fire && ref_beat.kind == KIND_REF_PRICE && ref_beat.flags[REF_FLAG_CLEAR]);
  cover_reference_ignored :
  cover property (ref_fire && (ref_beat.kind != KIND_REF_PRICE
      || ref_beat.instrument >= INSTRUMENT_FIELD_WIDTH'(INSTRUMENTS)));

  // EVENT ORDER AND FORWARDING
  cover_report_then_order_one_account :
  cover property (window_start && order_w4 && report_w4 && report_first_w4
      && ingress_all_report_w4.account == ingress_all_order_w4.account);
  cover_order_then_report_one_account :
  cover property (window_start && order_w4 && report_w4 && !report_first_w4
      && ingress_all_report_w4.account == ingress_all_order_w4.account);
  cover_orders_adjacent_one_account :
  cover property (window_start && order_w4 && order_w5
      && ingress_all_order_w4.account == ingress_all_order_w5.account);
  cover_orders_adjacent_one_position :
  cover property (window_start && order_w4 && order_w5
      && ingress_all_order_w4.account == ingress_all_order_w5.account
      && ingress_all_order_w4.instrument == ingress_all_order_w5.instrument);
  cover_position_middle_rejected :
  cover property (window_start && position_middle_rejected);
  cover_fill_then_replace :
  cover property (window_start && order_w4 && report_w4 && report_first_w4 && is_fill(
      ingress_all_report_w4
  ) && ingress_all_order_w4.event_type == ORDER_REPLACE && same_order(
      ingress_all_report_w4, ingress_all_order_w4
  ));
  cover_replace_then_fill :
  cover property (window_start && order_w4 && report_w4 && !report_first_w4 && is_fill(
      ingress_all_report_w4
  ) && ingress_all_order_w4.event_type == ORDER_REPLACE && same_order(
      ingress_all_report_w4, ingress_all_order_w4
  ));

  // REPORT EFFECTS
  cover_ack_new :
  cover property (answered(REPORT_ACK, ORDER_NEW));
  cover_ack_replace :
  cover property (answered(REPORT_ACK, ORDER_REPLACE));
  cover_ack_cancel :
  cover property (answered(REPORT_ACK, ORDER_CANCEL));
  cover_partial_fill :
  cover property (applied(REPORT_PARTIAL_FILL));
  cover_full_fill :
  cover property (applied(REPORT_FULL_FILL));
  cover_cancel_ack :
  cover property (applied(REPORT_CANCEL_ACK));
  cover_unsolicited_cancel :
  cover property (applied(REPORT_UNSOLICITED));
  cover_reject_new :
  cover property (answered(REPORT_REJECT, ORDER_NEW));
  cover_reject_replace :
  cover property (answered(REPORT_REJECT, ORDER_REPLACE));
  cover_reject_cancel :
  cover property (answered(REPORT_REJECT, ORDER_CANCEL));
  cover_report_unknown :
  cover property (report_l5 && !otable_audit_report_hit_l5);
  cover_report_overfill :
  cover property (report_l5 && otable_audit_overfill_l5);

  // KILL AND WALKER
  cover_kill_pin :
  cover property ($rose(kill_pin));
  cover_kill_write_global :
  cover property (regs_kill_write_valid && regs_kill_write_value
      && regs_kill_write_level == KILL_GLOBAL);
  cover_kill_write_session :
  cover property (regs_kill_write_valid && regs_kill_write_level == KILL_SESSION
      && (regs_kill_write_mask & ~kill_all_session_q) != '0);
  cover_kill_write_account :
  cover property (regs_kill_write_valid && regs_kill_write_value
      && regs_kill_write_level == KILL_ACCOUNT);
  cover_order_killed_at_edge :
  cover property (order_first_fire && !kill_any ##1 order_killed != KILL_NONE);
  cover_order_before_kill :
  cover property (order_first_fire && !kill_any ##1 !kill_any ##1 kill_any);
  cover_kill_during_walk :
  cover property (kill_regs_walking_q && kill_new);
  cover_kill_cleared_during_walk :
  cover property (kill_regs_walking_q && kill_cleared);
  cover_walker_mark :
  cover property (result_l5 && otable_kill_visit_mark_l5);
  cover_walker_rewalk :
  cover property (result_l5 && otable_kill_rewalk_l5);
  cover_walker_write_rearm :
  cover property (window_start && ingress_all_report_w4.kind == EVENT_ACCESS
      && ingress_all_report_w4.access.write
      && ingress_all_report_w4.access.table_id == TABLE_OPEN_ORDER && kill_any);
  cover_walker_visit_with_order :
  cover property (window_start && ingress_all_report_w4.kind == EVENT_VISIT
      && ingress_all_order_w4.kind == EVENT_ORDER);
  cover_walker_entries_left :
  cover property (result_l5 && report_w5_lane.kind == EVENT_VISIT
      && otable_kill_visit_left_l5 != '0);
  cover_walker_visit_dropped :
  cover property (visit_dropped_l5);
  cover_walker_dropped_visit_busy_set :
  cover property (visit_dropped_l5 && well_formed(
      ingress_all_order_w5, EVENT_ORDER
  ) && open_set_hash(
      SESSION_INDEX_WIDTH'(ingress_all_order_w5.session), ingress_all_order_w5.client_order_id
  ) == visit_set_l5 && report_hit_before_q && report_set_before_q == visit_set_l5);
  cover_walker_visit_with_client_cancel :
  cover property (window_start && ingress_all_report_w4.kind == EVENT_VISIT
      && ingress_all_order_w4.kind == EVENT_ORDER
      && ingress_all_order_w4.event_type == ORDER_CANCEL
      && open_set_hash(
      SESSION_INDEX_WIDTH'(ingress_all_order_w4.session), ingress_all_order_w4.client_order_id
  ) == ingress_all_report_w4.access.row[OPEN_SET_WIDTH-1:0]);
  cover_walk_marks_two_sets :
  cover property (visit_mark_l5 && walk_marked_q && visit_set_l5 != walk_first_set_q);
  cover_walk_return_after_kill :
  cover property (visit_mark_l5 && walk_marked_q && walk_extended_q
      && visit_set_l5 < walk_last_set_q);
  cover_gate_cancel_stalled_walk :
  cover property (kill_regs_walking_q && kill_ingress_cancel_valid && !ingress_kill_cancel_ready
      && m_egress_tvalid && !m_egress_tready);
  cover_walk_end_after_gate_cancel :
  cover property ($fell(kill_regs_walking_q) && since_visit_q == TAIL_WIDTH'(WALK_TAIL));

  // TOKEN BUCKETS
  // The session level is refilled and clamped at L2 of the order's round.
  logic session_bucket_l2;
  logic refill_product_valid;

  assign session_bucket_l2 = ingress_all_phase_q == PHASE_ORDER_WRITE && order_w4
      && ingress_all_order_w4.session < SESSION_FIELD_WIDTH'(SESSIONS);
  assign refill_product_valid = (ingress_all_phase_q == PHASE_REPORT_READ && well_formed(
      ingress_all_order_w2, EVENT_ORDER
  )) || (ingress_all_phase_q == PHASE_ORDER_WRITE && well_formed(
      ingress_all_order_w3, EVENT_ORDER
  ));

  cover_session_bucket_one_token :
  cover property (session_bucket_l2 && ingress_all_order_w4.event_type != ORDER_CANCEL
      && session_level_kept == ONE_TOKEN);
  cover_session_bucket_one_short :
  cover property (session_bucket_l2 && ingress_all_order_w4.event_type != ORDER_CANCEL
      && session_level_kept == ONE_TOKEN - 1'b1);
  cover_session_bucket_at_burst :
  cover property (session_bucket_l2 && session_level_sum_l2 == session_level_cap_l2);
  cover_account_bucket_one_token :
  cover property (account_bucket_checked_l1 && account_bucket_writes_l1
      && account_level_kept_l1 == ONE_TOKEN);
  cover_account_bucket_one_short :
  cover property (account_bucket_checked_l1 && account_bucket_writes_l1
      && account_level_kept_l1 == ONE_TOKEN - 1'b1);
  cover_refill_across_wrap :
  cover property (refill_product_valid && refill_minuend < refill_subtrahend
      && !refill_elapsed[TOD_WIDTH-1]);
  cover_refill_step_back :
  cover property (refill_product_valid && refill_elapsed[TOD_WIDTH-1]);
  cover_tod_wrap :
  cover property (tod_wrap);

  // CONFIGURATION
  cover_commit_between_orders :
  cover property (window_start && ingress_all_order_w1.kind == EVENT_ORDER ##4
      ingress_all_order_w1.kind == EVENT_ORDER && regs_all_epoch_q != $past(
      regs_all_epoch_q, 4
  ));
  cover_config_read_draining :
  cover property (window_start && ingress_all_order_w1.kind == EVENT_ORDER
      && draining);
  cover_staging_bank_full :
  cover property (tables_regs_reply_q.done && tables_regs_reply_q.error);
  cover_write_refused :
  cover property (s_axil_bvalid && s_axil_bresp == RESPONSE_SLVERR);
  cover_access_with_order :
  cover property (window_start && ingress_all_report_w4.kind == EVENT_ACCESS
      && ingress_all_order_w4.kind == EVENT_ORDER);
  cover_access_waited :
  cover property (access_taken && access_refusals_q != '0);
  cover_access_last_window :
  cover property (access_taken && access_refusals_q == REFUSAL_WIDTH'(ACCESS_WAIT_WINDOWS - 1));
  cover_access_refused_at_bound :
  cover property (access_refused && access_refusals_q == REFUSAL_WIDTH'(ACCESS_WAIT_WINDOWS - 1)
      ##1 !regs_ingress_access_valid);

  // AUDIT
  cover_audit_drop :
  cover property (audit_record_drop);
  cover_audit_gap :
  cover property (m_audit_tvalid && m_audit_tready && audit_first_q && audit_head.gap);
  cover_audit_gate_cancel :
  cover property (m_audit_tvalid && m_audit_tready && audit_first_q
      && audit_head.kind == AUDIT_CANCEL);

  // RESET
  cover_reset_mid_traffic :
  cover property (@(posedge clk) disable iff (1'b0) rst_n && lanes_busy ##1 !rst_n);
  cover_reset_mid_egress_record :
  cover property (@(posedge clk) disable iff (1'b0)
      rst_n && m_egress_tvalid && !m_egress_tlast ##1 !rst_n);
  cover_register_first_cycle :
  cover property (register_first && (s_axil_awvalid && s_axil_awready
      || s_axil_arvalid && s_axil_arready));
  cover_order_first_open_cycle :
  cover property ($rose(regs_ingress_open_q) && order_first_fire);
  cover_report_first_open_cycle :
  cover property ($rose(regs_ingress_open_q) && report_fire);

endmodule
