// Audit records of each loop round in apply order, the audit FIFO and the event counters.
module erd_audit
  import erd_pkg::*;
#(
    localparam int COUNTER_WIDTH = 32,
    localparam int COUNTER_INDEX_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // AUDIT STREAM
    output logic                  m_audit_tvalid,
    input  logic                  m_audit_tready,
    output logic [BEAT_WIDTH-1:0] m_audit_tdata,
    output logic                  m_audit_tlast,

    // verilator lint_off UNUSEDSIGNAL
    input logic [EPOCH_WIDTH-1:0] regs_all_epoch_q,  // the record keeps the low byte

    // LANES
    // A record takes only keys, types, flags and times from the lanes and the entry.
    input lane_t        ingress_all_order_w4,
    input lane_t        ingress_all_order_w5,
    input lane_t        ingress_all_report_w4,
    input order_entry_t otable_kill_visit_entry_l5,
    // verilator lint_on UNUSEDSIGNAL

    // LOOP RESULTS, held from L5 until the next round's L4
    input reason_e        eval_audit_reason_l5,
    input logic           otable_audit_report_hit_l5,
    input logic           otable_audit_overfill_l5,
    input logic           otable_kill_visit_mark_l5,
    input audit_figures_t expo_audit_order_figures_l5,
    input audit_figures_t expo_audit_report_figures_l5,

    // COUNTERS
    input  logic [COUNTER_INDEX_WIDTH-1:0] regs_audit_counter_index,
    output logic [      COUNTER_WIDTH-1:0] audit_regs_counter_value
);

  localparam int RECORD_WIDTH = $bits(audit_record_t);
  localparam int AUDIT_EPOCH_WIDTH = 8;
  localparam int AUDIT_TYPE_WIDTH = 4;  // event type and request fields
  localparam int ENTRY_WIDTH = BEAT_WIDTH + 1;  // beat and last flag
  localparam int FIFO_COUNT_WIDTH = $clog2(AUDIT_FIFO_DEPTH) + 1;
  localparam logic [FIFO_COUNT_WIDTH-1:0] RECORD_BEATS = FIFO_COUNT_WIDTH'(2);
  localparam logic [AUDIT_TYPE_WIDTH-1:0] CANCEL_EVENT_TYPE = AUDIT_TYPE_WIDTH'(ORDER_CANCEL);

  // Counter slots, as laid out in erd_audit_counters
  localparam int STATIC_REASONS = int'(REASON_COLLAR) + 1;
  localparam int LOOP_REASONS = int'(REASON_ACCOUNT_RATE) - int'(REASON_DUPLICATE) + 1;
  localparam int SLOT_REPORT_TYPE = STATIC_REASONS + LOOP_REASONS;
  localparam int SLOT_UNKNOWN = SLOT_REPORT_TYPE + REPORT_TYPES;
  localparam int SLOT_OVERFILL = SLOT_UNKNOWN + 1;
  localparam int SLOT_WALKER_CANCEL = SLOT_UNKNOWN + 2;
  localparam int SLOT_MALFORMED = SLOT_UNKNOWN + 3;
  localparam int SLOTS = SLOT_UNKNOWN + 4;
  localparam int SLOT_WIDTH = $clog2(SLOTS);

  // The two records of a round leave over four cycles from L5: the first at phases 1 and 2 of
  // W+5, the second at phase 3 and at phase 0 of W+6.
  localparam int PHASE_FIRST_HEAD = 1;
  localparam int PHASE_FIRST_TAIL = 2;
  localparam int PHASE_SECOND_HEAD = 3;
  localparam int PHASE_SECOND_TAIL = 0;

  // The epoch of round W+1 is sampled at each phase 0 and read four windows later.
  localparam int EPOCH_WINDOWS = 5;

  // PHASE
  logic [PHASES-1:0] phase_one_hot_q;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      // verilator lint_off PINCONNECTEMPTY
      .phase_q        (),                // only the one-hot decode is used
      // verilator lint_on PINCONNECTEMPTY
      .phase_one_hot_q(phase_one_hot_q)
  );

  // EPOCH PER WINDOW
  // A commit switches the epoch at a window boundary, so its value at phase 0 of W+1 is the one in
  // force for every event of window W.
  logic [EPOCH_WINDOWS-1:0][AUDIT_EPOCH_WIDTH-1:0] epoch_window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_window_q <= '0;
    end else if (phase_one_hot_q[0]) begin
      epoch_window_q <= {
        epoch_window_q[EPOCH_WINDOWS-2:0], regs_all_epoch_q[AUDIT_EPOCH_WIDTH-1:0]
      };
    end
  end

  // REPORT LANE FIELDS
  // The report lane moves on at the end of W+4, so the fields its record needs are kept for W+5.
  typedef struct packed {
    logic [TOD_WIDTH-1:0] tod;
    logic [SEQUENCE_WIDTH-1:0] sequence_number;
    logic [COID_WIDTH-1:0] client_order_id;
    logic [INSTRUMENT_FIELD_WIDTH-1:0] instrument;
    logic [ACCOUNT_FIELD_WIDTH-1:0] account;
    logic [SESSION_INDEX_WIDTH-1:0] session;
    logic [AUDIT_TYPE_WIDTH-1:0] request;
    logic [AUDIT_TYPE_WIDTH-1:0] event_type;
    logic framing_error;
    logic bad_field;
  } report_fields_t;

  report_fields_t report_w5;
  logic visit_w5;
  logic report_w5_valid;
  logic report_first_w5;  // applied before the order of its round

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_w5        <= 1'b0;
      report_w5_valid <= 1'b0;
      report_first_w5 <= 1'b0;
    end else if (phase_one_hot_q[PHASES-1]) begin
      visit_w5 <= ingress_all_report_w4.kind == EVENT_VISIT;
      report_w5_valid <= ingress_all_report_w4.kind == EVENT_REPORT;
      report_first_w5 <= report_goes_first(
          ingress_all_order_w4.kind,
          ingress_all_order_w4.arrival_phase,
          ingress_all_report_w4.kind,
          ingress_all_report_w4.arrival_phase
      );
    end
  end

  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASES-1]) begin
      report_w5.tod             <= ingress_all_report_w4.tod;
      report_w5.sequence_number <= ingress_all_report_w4.sequence_number;
      report_w5.client_order_id <= ingress_all_report_w4.client_order_id;
      report_w5.instrument      <= ingress_all_report_w4.instrument;
      report_w5.account         <= ingress_all_report_w4.account;
      report_w5.session         <= ingress_all_report_w4.session[SESSION_INDEX_WIDTH-1:0];
      report_w5.request         <= AUDIT_TYPE_WIDTH'(ingress_all_report_w4.request);
      report_w5.event_type      <= AUDIT_TYPE_WIDTH'(ingress_all_report_w4.event_type);
      report_w5.framing_error   <= ingress_all_report_w4.framing_error;
      report_w5.bad_field       <= ingress_all_report_w4.bad_field;
    end
  end

  // EVENTS OF THE ROUND
  logic order_record;
  logic report_record;
  logic cancel_record;
  logic lane_record;  // report or gate cancel
  logic report_malformed;
  logic first_is_lane;
  reason_e report_reason;

  assign order_record = ingress_all_order_w5.kind == EVENT_ORDER;
  assign report_record = report_w5_valid;
  assign cancel_record = visit_w5 && otable_kill_visit_mark_l5;
  assign lane_record = report_record || cancel_record;
  assign report_malformed = report_w5.framing_error || report_w5.bad_field;
  assign first_is_lane = lane_record && (report_first_w5 || !order_record);

  always_comb begin
    report_reason = REASON_NONE;
    if (report_w5.framing_error) report_reason = REASON_FRAMING;
    else if (report_w5.bad_field) report_reason = REASON_BAD_FIELD;
    else if (!otable_audit_report_hit_l5) report_reason = REASON_UNKNOWN_ORDER;
  end

  // COUNTERS
  // One count per phase: the verdict reason at 1, the report at 2, an overfill at 3 and a gate
  // cancel at 0 of the next window, after its record has taken the sequence number.
  logic count_valid;
  logic [SLOT_WIDTH-1:0] count_slot;
  logic cancel_count_q;
  logic record_drop;
  logic [COUNTER_WIDTH-1:0] walker_cancel_count;
  logic [SLOT_WIDTH-1:0] reason_slot;

  assign reason_slot = eval_audit_reason_l5 < REASON_DUPLICATE
      ? SLOT_WIDTH'(eval_audit_reason_l5)
      : SLOT_WIDTH'(eval_audit_reason_l5 - REASON_DUPLICATE + REASON_WIDTH'(STATIC_REASONS));

  always_comb begin
    count_valid = 1'b0;
    count_slot  = reason_slot;
    if (phase_one_hot_q[PHASE_FIRST_HEAD]) begin
      count_valid = order_record;
    end else if (phase_one_hot_q[PHASE_FIRST_TAIL]) begin
      count_valid = report_record;
      if (report_malformed) count_slot = SLOT_WIDTH'(SLOT_MALFORMED);
      else if (!otable_audit_report_hit_l5) count_slot = SLOT_WIDTH'(SLOT_UNKNOWN);
      else count_slot = SLOT_WIDTH'(SLOT_REPORT_TYPE) + SLOT_WIDTH'(report_w5.event_type);
    end else if (phase_one_hot_q[PHASE_SECOND_HEAD]) begin
      count_valid = report_record && otable_audit_overfill_l5;
      count_slot  = SLOT_WIDTH'(SLOT_OVERFILL);
    end else if (phase_one_hot_q[PHASE_SECOND_TAIL]) begin
      count_valid = cancel_count_q;
      count_slot  = SLOT_WIDTH'(SLOT_WALKER_CANCEL);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_count_q <= 1'b0;
    else if (phase_one_hot_q[PHASE_SECOND_HEAD]) cancel_count_q <= cancel_record;
  end

  erd_audit_counters u_counters (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .count_valid             (count_valid),
      .count_slot              (count_slot),
      .drop                    (record_drop),
      .walker_cancel_count     (walker_cancel_count),
      .regs_audit_counter_index(regs_audit_counter_index),
      .audit_regs_counter_value(audit_regs_counter_value)
  );

  // RECORD HEAD
  // The head beat of the first record is built at phase 1 and that of the second at phase 3, both
  // from the same round.
  logic head_cycle;
  logic head_lane;  // the record at this head is the report lane's
  logic head_valid;
  logic head_zero;
  audit_record_t head_record;
  logic signed [POSITION_WIDTH-1:0] head_position;

  assign head_cycle = phase_one_hot_q[PHASE_FIRST_HEAD] || phase_one_hot_q[PHASE_SECOND_HEAD];
  assign head_lane = phase_one_hot_q[PHASE_FIRST_HEAD] ? first_is_lane : !first_is_lane;
  assign head_valid = phase_one_hot_q[PHASE_FIRST_HEAD] ? order_record || lane_record
                                                        : order_record && lane_record;

  always_comb begin
    head_zero = eval_audit_reason_l5 >= REASON_FRAMING
        && eval_audit_reason_l5 <= REASON_UNKNOWN_INSTRUMENT;
    if (head_lane) head_zero = cancel_record || report_reason != REASON_NONE;
  end

  assign head_position = head_lane ? expo_audit_report_figures_l5.position_before
                                   : expo_audit_order_figures_l5.position_before;

  always_comb begin
    head_record = '0;
    head_record.kind = AUDIT_VERDICT;
    head_record.reason = eval_audit_reason_l5;
    head_record.event_type = AUDIT_TYPE_WIDTH'(ingress_all_order_w5.event_type);
    head_record.session = ingress_all_order_w5.session[SESSION_INDEX_WIDTH-1:0];
    head_record.account = ingress_all_order_w5.account;
    head_record.instrument = ingress_all_order_w5.instrument;
    head_record.client_order_id = ingress_all_order_w5.client_order_id;
    head_record.sequence_number = ingress_all_order_w5.sequence_number;
    head_record.timestamp = ingress_all_order_w5.tod;

    // The visit lane carries the time of day at which ingress took the visit.
    if (head_lane && cancel_record) begin
      head_record.kind            = AUDIT_CANCEL;
      head_record.reason          = REASON_NONE;
      head_record.event_type      = CANCEL_EVENT_TYPE;
      head_record.session         = otable_kill_visit_entry_l5.session;
      head_record.account         = otable_kill_visit_entry_l5.account;
      head_record.instrument      = otable_kill_visit_entry_l5.instrument;
      head_record.client_order_id = otable_kill_visit_entry_l5.client_order_id;
      head_record.sequence_number = walker_cancel_count;
      head_record.timestamp       = report_w5.tod;
    end else if (head_lane) begin
      head_record.kind            = AUDIT_REPORT;
      head_record.reason          = report_reason;
      head_record.event_type      = report_w5.event_type;
      head_record.request         = report_w5.request;
      head_record.session         = report_w5.session;
      head_record.account         = report_w5.account;
      head_record.instrument      = report_w5.instrument;
      head_record.client_order_id = report_w5.client_order_id;
      head_record.sequence_number = report_w5.sequence_number;
      head_record.timestamp       = report_w5.tod;
    end

    head_record.epoch = epoch_window_q[EPOCH_WINDOWS-1];
    if (!head_zero) head_record.position_before = head_position;
  end

  // RECORD TAIL
  // The figures of the record are still held by the exposure unit a cycle after its head.
  logic tail_due_q;
  logic tail_lane_q;
  logic tail_zero_q;
  audit_figures_t tail_figures;
  audit_record_t tail_record;

  assign tail_figures = tail_lane_q ? expo_audit_report_figures_l5 : expo_audit_order_figures_l5;

  always_comb begin
    tail_record = '0;
    if (!tail_zero_q) begin
      tail_record.position_before = tail_figures.position_before;
      tail_record.position_after  = tail_figures.position_after;
      tail_record.credit_before   = tail_figures.credit_before;
      tail_record.credit_after    = tail_figures.credit_after;
    end
  end

  // FIFO WRITE
  // A record goes in only with room for both beats, checked at its head.
  logic gap_q;
  logic record_room;
  logic record_push;
  logic fifo_push_valid;
  logic [ENTRY_WIDTH-1:0] fifo_push_data;
  logic [ENTRY_WIDTH-1:0] fifo_pop_data;
  logic [FIFO_COUNT_WIDTH-1:0] fifo_free_count;
  // Room is checked for a whole record before its first beat, which the checker verifies on these.
  // verilator lint_off UNUSEDSIGNAL
  logic fifo_push_ready;
  logic [FIFO_COUNT_WIDTH-1:0] fifo_fill_count;
  audit_record_t push_record;
  // verilator lint_on UNUSEDSIGNAL

  assign record_room = fifo_free_count >= RECORD_BEATS;
  assign record_push = head_cycle && head_valid && record_room;
  assign record_drop = head_cycle && head_valid && !record_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q      <= 1'b0;
      tail_due_q <= 1'b0;
    end else begin
      if (head_cycle && head_valid) gap_q <= record_drop;
      tail_due_q <= record_push;
    end
  end

  always_ff @(posedge clk) begin
    if (head_cycle) begin
      tail_lane_q <= head_lane;
      tail_zero_q <= head_zero;
    end
  end

  always_comb begin
    push_record = tail_record;
    if (!tail_due_q) begin
      push_record = head_record;
      push_record.gap = gap_q;
    end
  end

  assign fifo_push_valid = record_push || tail_due_q;
  assign fifo_push_data = tail_due_q ? {1'b1, push_record[RECORD_WIDTH-1:BEAT_WIDTH]}
                                     : {1'b0, push_record[BEAT_WIDTH-1:0]};

  erd_fifo #(
      .DEPTH(AUDIT_FIFO_DEPTH),
      .WIDTH(ENTRY_WIDTH)
  ) u_audit_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push_valid),
      .push_ready(fifo_push_ready),
      .push_data (fifo_push_data),
      .pop_valid (m_audit_tvalid),
      .pop_ready (m_audit_tready),
      .pop_data  (fifo_pop_data),
      .fill_count(fifo_fill_count),
      .free_count(fifo_free_count)
  );

  assign m_audit_tdata = fifo_pop_data[BEAT_WIDTH-1:0];
  assign m_audit_tlast = fifo_pop_data[BEAT_WIDTH];

endmodule
