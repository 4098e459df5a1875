// Input streams, window pacing, stamping and the lane records of the gate.
module erd_ingress
  import erd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TOD_WIDTH-1:0] tod_ns,

    // ORDER STREAM
    input  logic                  s_order_tvalid,
    output logic                  s_order_tready,
    input  logic [BEAT_WIDTH-1:0] s_order_tdata,
    input  logic                  s_order_tlast,

    // REPORT STREAM
    input  logic                  s_report_tvalid,
    output logic                  s_report_tready,
    input  logic [BEAT_WIDTH-1:0] s_report_tdata,
    input  logic                  s_report_tlast,

    // REFERENCE PRICE STREAM
    input  logic                      s_ref_tvalid,
    output logic                      s_ref_tready,
    input  logic [REF_BEAT_WIDTH-1:0] s_ref_tdata,

    // EGRESS
    output logic                         m_egress_tvalid,
    input  logic                         m_egress_tready,
    output logic [       BEAT_WIDTH-1:0] m_egress_tdata,
    output logic                         m_egress_tlast,
    output logic [EGRESS_USER_WIDTH-1:0] m_egress_tuser,

    // CONTROL
    input logic regs_ingress_open_q,
    input logic regs_all_enable_q,

    // KILL SAMPLING
    output logic [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    input  logic                           kill_all_global_q,
    input  logic [           SESSIONS-1:0] kill_all_session_q,
    input  logic [           ACCOUNTS-1:0] kill_all_account_q,

    // REPORT-LANE FILL-INS
    output logic    ingress_all_slot_idle_q,
    input  logic    kill_ingress_visit_valid_q,
    input  visit_t  kill_ingress_visit_q,
    input  logic    regs_ingress_access_valid,
    input  access_t regs_ingress_access,

    // GATE CANCELS
    input  logic         kill_ingress_cancel_valid,
    input  order_beat0_t kill_ingress_cancel_record,
    output logic         ingress_kill_cancel_ready,

    // REFERENCE PRICE FEED
    output logic                        ingress_price_valid_q,
    output ref_beat_t                   ingress_price_beat_q,
    output logic      [  TOD_WIDTH-1:0] ingress_price_tod_q,
    output logic      [PHASE_WIDTH-1:0] ingress_price_phase_q,

    // SCHEDULE AND LANES
    output logic  [CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    output lane_t                         ingress_all_order_w1,
    output lane_t                         ingress_all_order_w2,
    output lane_t                         ingress_all_order_w3,
    output lane_t                         ingress_all_order_w4,
    output lane_t                         ingress_all_order_w5,
    output lane_t                         ingress_all_report_w1,
    output lane_t                         ingress_all_report_w2,
    output lane_t                         ingress_all_report_w3,
    output lane_t                         ingress_all_report_w4
);

  localparam logic [PHASE_WIDTH-1:0] LAST_PHASE = PHASE_WIDTH'(PHASES - 1);
  localparam int SKID_COUNT_WIDTH = $clog2(SKID_DEPTH) + 1;
  localparam logic [SKID_COUNT_WIDTH-1:0] ORDER_BEATS = SKID_COUNT_WIDTH'(2);

  if (CYCLE_STAMP_WIDTH < PHASE_WIDTH) begin : g_stamp_check
    $error("the cycle stamp must hold the phase");
  end

  // SCHEDULE
  logic         [CYCLE_STAMP_WIDTH-1:0] cycle_count_q;
  logic         [      PHASE_WIDTH-1:0] window_phase;
  logic                                 window_start_q;  // phase 0
  logic                                 window_end_q;  // last phase

  // ORDER STREAM
  /* verilator lint_off UNUSEDSIGNAL */  // client data is forwarded on egress, never parsed
  order_beat0_t                         order_beat0;
  order_beat1_t                         order_beat1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 order_ready_q;
  logic                                 order_slot_q;  // cycle after a first beat
  logic                                 order_expect_q;  // that first beat asked for a second one
  logic                                 order_fire;
  logic                                 order_first_fire;
  logic                                 order_second_fire;
  logic signed  [      PRICE_WIDTH-1:0] order_second_price;
  logic         [   QUANTITY_WIDTH-1:0] order_second_quantity;
  logic                                 order_second_framing;
  logic                                 order_started;
  logic                                 order_started_d;
  logic                                 order_room_d;
  logic                                 order_ready_d;
  logic         [   SEQUENCE_WIDTH-1:0] order_sequence_q;
  logic                                 order_session_en;
  lane_t                                order_first_record;
  logic                                 order_merge_w0;
  logic                                 order_merge_w1;
  lane_t                                order_w0_q;
  lane_t                                order_w0_d;
  logic                                 order_w0_en;
  lane_t                                order_w1_q;
  logic                                 order_w1_en;
  lane_t                                order_w1_d;
  lane_t                                order_w2_q;
  lane_t                                order_w3_q;
  lane_t                                order_w4_q;
  lane_t                                order_w5_q;

  // REPORT STREAM
  /* verilator lint_off UNUSEDSIGNAL */  // exchange data and reserved bits are not parsed
  report_beat_t                         report_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 report_ready_q;
  logic                                 report_fire;
  logic                                 report_started_d;
  logic         [   SEQUENCE_WIDTH-1:0] report_sequence_q;
  lane_t                                report_record;
  lane_t                                report_w0_q;
  lane_t                                report_w0_d;
  logic                                 report_w0_en;
  logic                                 report_slot_idle_d;
  logic                                 report_slot_free;
  logic                                 report_visit_taken;
  logic                                 report_access_taken;
  lane_t                                report_fill_record;
  lane_t                                report_w1_d;
  lane_t                                report_w1_q;
  lane_t                                report_w2_q;
  lane_t                                report_w3_q;
  lane_t                                report_w4_q;

  // REFERENCE PRICE STREAM
  logic                                 ref_ready_q;
  logic                                 ref_started_q;
  logic                                 ref_started_d;
  logic                                 ref_fire;

  // SKID
  logic                                 skid_push_valid;
  logic         [       BEAT_WIDTH-1:0] skid_push_data;
  logic                                 skid_pop;
  logic         [ SKID_COUNT_WIDTH-1:0] skid_free_count;
  logic         [ SKID_COUNT_WIDTH-1:0] skid_free_d;

  // SCHEDULE
  // The window edges are decoded a cycle ahead into flops of their own, because they enable every
  // lane register and should not hang on the counter output that leaves the unit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count_q  <= '0;
      window_start_q <= 1'b1;
      window_end_q   <= 1'b0;
    end else begin
      cycle_count_q  <= cycle_count_q + 1'b1;
      window_start_q <= cycle_count_q[PHASE_WIDTH-1:0] == LAST_PHASE;
      window_end_q   <= cycle_count_q[PHASE_WIDTH-1:0] == LAST_PHASE - 1'b1;
    end
  end

  assign ingress_all_cycle_q = cycle_count_q;
  assign window_phase = cycle_count_q[PHASE_WIDTH-1:0];

  // LANE STAMP
  // The arrival phase is the low end of the arrival cycle, so the lane registers keep only the
  // cycle and the phase field is filled in at the outputs.
  function automatic lane_t with_phase(lane_t lane);
    lane_t stamped;
    stamped = lane;
    stamped.arrival_phase = lane.arrival_cycle[PHASE_WIDTH-1:0];
    return stamped;
  endfunction

  // ORDER HANDSHAKE
  assign order_beat0 = order_beat0_t'(s_order_tdata);
  assign order_beat1 = order_beat1_t'(s_order_tdata);

  assign s_order_tready = order_ready_q && regs_ingress_open_q;
  assign order_fire = s_order_tvalid && s_order_tready;
  assign order_first_fire = order_fire && !order_slot_q;
  assign order_second_fire = order_fire && order_expect_q;

  // ORDER PACING
  // The cycle after a first beat always pushes one beat into the skid (the second beat or a zero
  // filler), so no first beat is taken there even when it opens a new window.
  assign order_started = order_w0_q.kind == EVENT_ORDER;
  assign order_started_d = !window_end_q && (order_started || order_first_fire);
  assign skid_free_d = skid_free_count - SKID_COUNT_WIDTH'(skid_push_valid)
      + SKID_COUNT_WIDTH'(skid_pop);
  assign order_room_d = skid_free_d >= ORDER_BEATS;
  assign order_ready_d = (order_first_fire && !s_order_tlast)
      || (!order_first_fire && !order_started_d && order_room_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ready_q  <= 1'b0;
      order_slot_q   <= 1'b0;
      order_expect_q <= 1'b0;
    end else begin
      order_ready_q  <= order_ready_d;
      order_slot_q   <= order_first_fire;
      order_expect_q <= order_first_fire && !s_order_tlast;
    end
  end

  // The count moves on at the end of the second-beat cycle, so both beats carry one number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_sequence_q <= '0;
    end else if (order_slot_q) begin
      order_sequence_q <= order_sequence_q + 1'b1;
    end
  end

  // KILL SAMPLING
  logic  [ACCOUNT_FIELD_WIDTH-1:0] kill_account_q;
  kill_e                           order_killed;

  assign order_session_en = order_first_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_kill_session_q <= '0;
      kill_account_q         <= '0;
    end else if (order_session_en) begin
      ingress_kill_session_q <= order_beat0.session;
      kill_account_q         <= order_beat0.account;
    end
  end

  // Select the kill bit here, from the flops of erd_rate_kill, so that no path leaves this unit
  // through logic there and comes back.
  always_comb begin
    order_killed = KILL_NONE;
    if (kill_all_global_q) begin
      order_killed = KILL_GLOBAL;
    end else if (ingress_kill_session_q < SESSION_FIELD_WIDTH'(SESSIONS)
        && kill_all_session_q[ingress_kill_session_q[SESSION_INDEX_WIDTH-1:0]]) begin
      order_killed = KILL_SESSION;
    end else if (kill_account_q < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)
        && kill_all_account_q[kill_account_q[ACCOUNT_INDEX_WIDTH-1:0]]) begin
      order_killed = KILL_ACCOUNT;
    end
  end

  // ORDER RECORD
  always_comb begin
    order_first_record = LANE_IDLE;
    order_first_record.kind = EVENT_ORDER;
    order_first_record.event_type = order_beat0.order_type;
    order_first_record.side = order_beat0.side;
    order_first_record.session = order_beat0.session;
    order_first_record.account = order_beat0.account;
    order_first_record.instrument = order_beat0.instrument;
    order_first_record.client_order_id = order_beat0.client_order_id;
    order_first_record.bad_field = order_beat0.order_type > ORDER_REPLACE
        || order_beat0.side > SIDE_SELL;
    order_first_record.framing_error = order_beat0.kind != KIND_ORDER || s_order_tlast;
    order_first_record.arrival_cycle = ingress_all_cycle_q;
    order_first_record.tod = tod_ns;
    order_first_record.sequence_number = order_sequence_q;
  end

  // SECOND BEAT
  // A missing second beat leaves price and quantity at zero. The kill and enable samples are taken
  // in the same cycle.
  assign order_second_price = order_second_fire ? order_beat1.price : '0;
  assign order_second_quantity = order_second_fire ? order_beat1.quantity : '0;
  assign order_second_framing = !order_second_fire || !s_order_tlast;

  function automatic lane_t add_second_beat(lane_t record, logic signed [PRICE_WIDTH-1:0] price,
                                            logic [QUANTITY_WIDTH-1:0] quantity,
                                            logic framing_error, kill_e killed, logic enable);
    lane_t merged;
    merged = record;
    merged.price = price;
    merged.quantity = quantity;
    merged.framing_error = record.framing_error || framing_error;
    merged.killed = killed;
    merged.disabled = !enable;
    return merged;
  endfunction

  // A first beat at the last phase goes straight into w1, so its second beat lands there.
  assign order_merge_w0 = order_slot_q && !window_start_q;
  assign order_merge_w1 = order_slot_q && window_start_q;

  always_comb begin
    order_w0_d = order_w0_q;
    if (order_merge_w0) begin
      order_w0_d = add_second_beat(
        order_w0_q,
        order_second_price,
        order_second_quantity,
        order_second_framing,
        order_killed,
        regs_all_enable_q
      );
    end
    if (order_first_fire) order_w0_d = order_first_record;
  end

  assign order_w0_en = window_end_q || order_first_fire || order_merge_w0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_w0_q <= LANE_IDLE;
    end else if (order_w0_en) begin
      order_w0_q <= window_end_q ? LANE_IDLE : order_w0_d;
    end
  end

  // ORDER LANE
  assign order_w1_en = window_end_q || order_merge_w1;
  assign order_w1_d = window_end_q ? order_w0_d : add_second_beat(
      order_w1_q,
      order_second_price,
      order_second_quantity,
      order_second_framing,
      order_killed,
      regs_all_enable_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_w1_q <= LANE_IDLE;
    end else if (order_w1_en) begin
      order_w1_q <= order_w1_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_w2_q <= LANE_IDLE;
      order_w3_q <= LANE_IDLE;
      order_w4_q <= LANE_IDLE;
      order_w5_q <= LANE_IDLE;
    end else if (window_end_q) begin
      order_w2_q <= order_w1_q;
      order_w3_q <= order_w2_q;
      order_w4_q <= order_w3_q;
      order_w5_q <= order_w4_q;
    end
  end

  assign ingress_all_order_w1 = with_phase(order_w1_q);
  assign ingress_all_order_w2 = with_phase(order_w2_q);
  assign ingress_all_order_w3 = with_phase(order_w3_q);
  assign ingress_all_order_w4 = with_phase(order_w4_q);
  assign ingress_all_order_w5 = with_phase(order_w5_q);

  // REPORT HANDSHAKE
  assign report_beat = report_beat_t'(s_report_tdata);

  assign s_report_tready = report_ready_q && regs_ingress_open_q;
  assign report_fire = s_report_tvalid && s_report_tready;
  assign report_started_d = !window_end_q && (report_w0_q.kind == EVENT_REPORT || report_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_ready_q <= 1'b0;
    end else begin
      report_ready_q <= !report_started_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_sequence_q <= '0;
    end else if (report_fire) begin
      report_sequence_q <= report_sequence_q + 1'b1;
    end
  end

  // REPORT RECORD
  always_comb begin
    report_record = LANE_IDLE;
    report_record.kind = EVENT_REPORT;
    report_record.event_type = report_beat.report_type;
    report_record.request = report_beat.request;
    report_record.session = report_beat.session;
    report_record.account = report_beat.account;
    report_record.instrument = report_beat.instrument;
    report_record.client_order_id = report_beat.client_order_id;
    report_record.price = report_beat.price;
    report_record.quantity = report_beat.quantity;
    report_record.bad_field = report_beat.report_type > REPORT_UNSOLICITED
        || report_beat.request > ORDER_REPLACE;
    report_record.framing_error = report_beat.kind != KIND_REPORT || !s_report_tlast;
    report_record.arrival_cycle = ingress_all_cycle_q;
    report_record.tod = tod_ns;
    report_record.sequence_number = report_sequence_q;
  end

  assign report_w0_d  = report_fire ? report_record : report_w0_q;
  assign report_w0_en = window_end_q || report_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_w0_q <= LANE_IDLE;
    end else if (report_w0_en) begin
      report_w0_q <= window_end_q ? LANE_IDLE : report_w0_d;
    end
  end

  // REPORT-LANE FILL-INS
  // The slot flop marks a last phase with no report earlier in the window, where report_ready_q is
  // set as well. erd_rate_kill and erd_regs decide their own grants from it in the same way.
  // A waiting table command goes ahead of a visit, so its slot depends only on report arrivals.
  // Init owns every table slot, so no fill-in goes out before the streams open.
  assign report_slot_idle_d = window_phase == LAST_PHASE - 1'b1 && !report_started_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ingress_all_slot_idle_q <= 1'b0;
    else ingress_all_slot_idle_q <= report_slot_idle_d;
  end

  assign report_slot_free =
      report_slot_available(ingress_all_slot_idle_q, regs_ingress_open_q, s_report_tvalid);
  assign report_access_taken = report_slot_free && regs_ingress_access_valid;
  assign report_visit_taken = report_slot_free && kill_ingress_visit_valid_q
      && !regs_ingress_access_valid;

  always_comb begin
    report_fill_record               = LANE_IDLE;
    report_fill_record.arrival_cycle = ingress_all_cycle_q;
    report_fill_record.tod           = tod_ns;
    if (regs_ingress_access_valid) begin
      report_fill_record.kind   = EVENT_ACCESS;
      report_fill_record.access = regs_ingress_access;
    end else begin
      report_fill_record.kind = EVENT_VISIT;
      report_fill_record.access.table_id = TABLE_OPEN_ORDER;
      report_fill_record.access.row =
          $bits(report_fill_record.access.row)'(kill_ingress_visit_q.set);
      report_fill_record.visit_generation = kill_ingress_visit_q.generation;
    end
  end

  assign report_w1_d = report_visit_taken || report_access_taken ? report_fill_record : report_w0_d;

  // REPORT LANE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_w1_q <= LANE_IDLE;
      report_w2_q <= LANE_IDLE;
      report_w3_q <= LANE_IDLE;
      report_w4_q <= LANE_IDLE;
    end else if (window_end_q) begin
      report_w1_q <= report_w1_d;
      report_w2_q <= report_w1_q;
      report_w3_q <= report_w2_q;
      report_w4_q <= report_w3_q;
    end
  end

  assign ingress_all_report_w1 = with_phase(report_w1_q);
  assign ingress_all_report_w2 = with_phase(report_w2_q);
  assign ingress_all_report_w3 = with_phase(report_w3_q);
  assign ingress_all_report_w4 = with_phase(report_w4_q);

  // REFERENCE PRICE
  assign s_ref_tready = ref_ready_q && regs_ingress_open_q;
  assign ref_fire = s_ref_tvalid && s_ref_tready;
  assign ref_started_d = !window_end_q && (ref_started_q || ref_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_ready_q           <= 1'b0;
      ref_started_q         <= 1'b0;
      ingress_price_valid_q <= 1'b0;
    end else begin
      ref_ready_q           <= !ref_started_d;
      ref_started_q         <= ref_started_d;
      ingress_price_valid_q <= ref_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (ref_fire) begin
      ingress_price_beat_q  <= ref_beat_t'(s_ref_tdata);
      ingress_price_tod_q   <= tod_ns;
      ingress_price_phase_q <= window_phase;
    end
  end

  // EGRESS
  // The cycle after a first beat pushes the second beat, or zeros when it is missing.
  assign skid_push_valid = order_first_fire || order_slot_q;
  assign skid_push_data  = order_slot_q && !order_second_fire ? '0 : s_order_tdata;

  erd_egress_skid u_egress_skid (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .client_push_valid         (skid_push_valid),
      .client_push_data          (skid_push_data),
      .client_pop                (skid_pop),
      .client_free_count         (skid_free_count),
      .kill_ingress_cancel_valid (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record(kill_ingress_cancel_record),
      .ingress_kill_cancel_ready (ingress_kill_cancel_ready),
      .m_egress_tvalid           (m_egress_tvalid),
      .m_egress_tready           (m_egress_tready),
      .m_egress_tdata            (m_egress_tdata),
      .m_egress_tlast            (m_egress_tlast),
      .m_egress_tuser            (m_egress_tuser)
  );

endmodule
