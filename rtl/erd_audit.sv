// Audit records in apply order, the audit FIFO and the event counters.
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
    // verilator lint_on UNUSEDSIGNAL

    // APPLIED EVENTS
    input logic eval_all_apply_valid_a1,
    input logic eval_all_apply_report_a1,
    // A record takes only keys, types, flags and times from the lane and the entry, and the reason
    // code already marks an accept.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t eval_all_apply_event_a1,
    input logic eval_all_apply_accept_a1,
    input order_entry_t otable_kill_visit_entry_a1,
    // verilator lint_on UNUSEDSIGNAL
    input reason_e eval_all_apply_reason_a1,
    input logic otable_audit_report_hit_a1,
    input logic otable_audit_overfill_a1,
    input logic otable_kill_visit_mark_a1,
    input logic expo_audit_valid_a2,
    input audit_figures_t expo_audit_figures_a2,

    // COUNTERS
    input  logic [COUNTER_INDEX_WIDTH-1:0] regs_audit_counter_index,
    output logic [      COUNTER_WIDTH-1:0] audit_regs_counter_value
);

  localparam int RECORD_WIDTH = $bits(audit_record_t);
  localparam int FIGURES_WIDTH = $bits(audit_figures_t);
  localparam int HEADER_WIDTH = RECORD_WIDTH - FIGURES_WIDTH;
  localparam int AUDIT_EPOCH_WIDTH = 8;
  localparam int AUDIT_TYPE_WIDTH = 4;  // event type and request fields
  localparam int WORD_BYTES = COUNTER_WIDTH / 8;
  localparam int ENTRY_WIDTH = BEAT_WIDTH + 1;  // beat and last flag
  localparam int FIFO_COUNT_WIDTH = $clog2(AUDIT_FIFO_DEPTH) + 1;
  localparam logic [FIFO_COUNT_WIDTH-1:0] RECORD_BEATS = FIFO_COUNT_WIDTH'(2);
  localparam logic [AUDIT_TYPE_WIDTH-1:0] CANCEL_EVENT_TYPE = AUDIT_TYPE_WIDTH'(ORDER_CANCEL);

  // The epoch in force for an event is the one of its round W+1. The a1 cycle is at phase 1 or 3 of
  // W+4, and in both cases the cycle twelve before it lies in W+1.
  localparam int EPOCH_DELAY = 12;

  // Counter indices are word offsets from the first reason counter.
  function automatic int counter_slot(logic [REG_ADDR_WIDTH-1:0] address);
    return (int'(address) - int'(REG_REASON_COUNT)) / WORD_BYTES;
  endfunction

  localparam int REPORT_COUNTER_BASE = counter_slot(REG_REPORT_COUNT);
  localparam int COUNTER_UNKNOWN = counter_slot(REG_UNKNOWN_REPORTS);
  localparam int COUNTER_OVERFILLS = counter_slot(REG_OVERFILLS);
  localparam int COUNTER_DROPS = counter_slot(REG_AUDIT_DROPS);
  localparam int COUNTER_WALKER_CANCELS = counter_slot(REG_WALKER_CANCELS);
  localparam int COUNTER_MALFORMED = counter_slot(REG_MALFORMED_REPORTS);
  localparam int REASON_INDEX_WIDTH = $clog2(REASON_COUNTERS);
  localparam int REPORT_INDEX_WIDTH = $clog2(REPORT_TYPES);

  // EVENTS
  logic verdict_a1;
  logic report_a1;
  logic cancel_a1;
  logic malformed_a1;
  logic unknown_a1;
  reason_e report_reason_a1;

  assign verdict_a1 = eval_all_apply_valid_a1 && !eval_all_apply_report_a1;
  assign report_a1 = eval_all_apply_valid_a1 && eval_all_apply_report_a1
      && eval_all_apply_event_a1.kind == EVENT_REPORT;
  assign cancel_a1 = eval_all_apply_valid_a1 && eval_all_apply_report_a1
      && otable_kill_visit_mark_a1;
  assign malformed_a1 = eval_all_apply_event_a1.framing_error || eval_all_apply_event_a1.bad_field;
  assign unknown_a1 = !malformed_a1 && !otable_audit_report_hit_a1;

  always_comb begin
    report_reason_a1 = REASON_NONE;
    if (eval_all_apply_event_a1.framing_error) report_reason_a1 = REASON_FRAMING;
    else if (eval_all_apply_event_a1.bad_field) report_reason_a1 = REASON_BAD_FIELD;
    else if (!otable_audit_report_hit_a1) report_reason_a1 = REASON_UNKNOWN_ORDER;
  end

  // EPOCH DELAY
  logic [EPOCH_DELAY-1:0][AUDIT_EPOCH_WIDTH-1:0] epoch_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_line_q <= '0;
    end else begin
      epoch_line_q <= {epoch_line_q[EPOCH_DELAY-2:0], regs_all_epoch_q[AUDIT_EPOCH_WIDTH-1:0]};
    end
  end

  // RECORD HEADER
  logic [COUNTER_WIDTH-1:0] walker_cancel_count_q;  // also the gate cancel sequence number
  // verilator lint_off UNUSEDSIGNAL
  audit_record_t header_a1;  // figures join a cycle later
  // verilator lint_on UNUSEDSIGNAL
  logic header_zero_a1;
  logic header_valid_a2;
  logic header_zero_a2;
  logic [HEADER_WIDTH-1:0] header_a2;

  always_comb begin
    header_a1 = '0;
    header_a1.kind = AUDIT_VERDICT;
    header_a1.reason = eval_all_apply_reason_a1;
    header_a1.event_type = AUDIT_TYPE_WIDTH'(eval_all_apply_event_a1.event_type);
    header_a1.session = eval_all_apply_event_a1.session[SESSION_INDEX_WIDTH-1:0];
    header_a1.account = eval_all_apply_event_a1.account;
    header_a1.instrument = eval_all_apply_event_a1.instrument;
    header_a1.client_order_id = eval_all_apply_event_a1.client_order_id;
    header_a1.sequence_number = eval_all_apply_event_a1.sequence_number;
    header_a1.epoch = epoch_line_q[EPOCH_DELAY-1];
    header_a1.timestamp = eval_all_apply_event_a1.tod;
    header_zero_a1 = eval_all_apply_reason_a1 >= REASON_FRAMING
        && eval_all_apply_reason_a1 <= REASON_UNKNOWN_INSTRUMENT;

    if (report_a1) begin
      header_a1.kind    = AUDIT_REPORT;
      header_a1.reason  = report_reason_a1;
      header_a1.request = AUDIT_TYPE_WIDTH'(eval_all_apply_event_a1.request);
      header_zero_a1    = report_reason_a1 != REASON_NONE;
    end

    // The visit lane carries the time of day at which ingress took the visit.
    if (cancel_a1) begin
      header_a1.kind            = AUDIT_CANCEL;
      header_a1.reason          = REASON_NONE;
      header_a1.event_type      = CANCEL_EVENT_TYPE;
      header_a1.session         = otable_kill_visit_entry_a1.session;
      header_a1.account         = otable_kill_visit_entry_a1.account;
      header_a1.instrument      = otable_kill_visit_entry_a1.instrument;
      header_a1.client_order_id = otable_kill_visit_entry_a1.client_order_id;
      header_a1.sequence_number = walker_cancel_count_q;
      header_zero_a1            = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_a2 <= 1'b0;
      header_zero_a2  <= 1'b0;
    end else begin
      header_valid_a2 <= verdict_a1 || report_a1 || cancel_a1;
      header_zero_a2  <= header_zero_a1;
    end
  end

  always_ff @(posedge clk) begin
    if (verdict_a1 || report_a1 || cancel_a1) header_a2 <= header_a1[HEADER_WIDTH-1:0];
  end

  // WHOLE RECORD
  // Both beats go into the FIFO on consecutive cycles. Records come at most every other cycle, so
  // the second beat never meets the next first beat.
  logic gap_q;
  logic record_room;
  logic record_push;
  logic record_drop;
  audit_figures_t figures_a2;
  audit_record_t record_a2;
  logic second_valid_q;
  logic [BEAT_WIDTH-1:0] second_beat_q;

  logic fifo_push_valid;
  logic [ENTRY_WIDTH-1:0] fifo_push_data;
  logic [ENTRY_WIDTH-1:0] fifo_pop_data;
  logic [FIFO_COUNT_WIDTH-1:0] fifo_free_count;
  // Room is checked for a whole record before its first beat, which the checker verifies on these.
  // verilator lint_off UNUSEDSIGNAL
  logic fifo_push_ready;
  logic [FIFO_COUNT_WIDTH-1:0] fifo_fill_count;
  // verilator lint_on UNUSEDSIGNAL

  assign figures_a2 = expo_audit_valid_a2 && !header_zero_a2 ? expo_audit_figures_a2 : '0;

  always_comb begin
    record_a2 = audit_record_t'({figures_a2, header_a2});
    record_a2.gap = gap_q;
  end

  assign record_room = fifo_free_count >= RECORD_BEATS;
  assign record_push = header_valid_a2 && record_room;
  assign record_drop = header_valid_a2 && !record_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q          <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      if (header_valid_a2) gap_q <= record_drop;
      second_valid_q <= record_push;
    end
  end

  always_ff @(posedge clk) begin
    if (record_push) second_beat_q <= record_a2[RECORD_WIDTH-1:BEAT_WIDTH];
  end

  assign fifo_push_valid = record_push || second_valid_q;
  assign fifo_push_data = second_valid_q ? {1'b1, second_beat_q}
                                         : {1'b0, record_a2[BEAT_WIDTH-1:0]};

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

  // REASON AND REPORT COUNTERS
  // One verdict and one report apply per window, so each group shares one incrementer. The reason
  // group could move to a small single-port RAM with one read-modify-write per window.
  logic [REASON_COUNTERS-1:0][COUNTER_WIDTH-1:0] reason_count_q;
  logic [REPORT_TYPES-1:0][COUNTER_WIDTH-1:0] report_count_q;
  logic [REASON_INDEX_WIDTH-1:0] reason_index;
  logic [REPORT_INDEX_WIDTH-1:0] report_index;
  logic reason_count_en;
  logic report_count_en;
  logic [COUNTER_WIDTH-1:0] reason_count_next;
  logic [COUNTER_WIDTH-1:0] report_count_next;

  assign reason_index = eval_all_apply_reason_a1[REASON_INDEX_WIDTH-1:0];
  assign report_index = eval_all_apply_event_a1.event_type[REPORT_INDEX_WIDTH-1:0];
  assign reason_count_en = verdict_a1 && eval_all_apply_reason_a1 < REASON_WIDTH'(REASON_COUNTERS);
  assign report_count_en = report_a1 && !malformed_a1 && otable_audit_report_hit_a1
      && eval_all_apply_event_a1.event_type < 8'(REPORT_TYPES);
  assign reason_count_next = reason_count_q[reason_index] + 1'b1;
  assign report_count_next = report_count_q[report_index] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reason_count_q <= '0;
    end else begin
      for (int code = 0; code < REASON_COUNTERS; code++) begin
        if (reason_count_en && reason_index == REASON_INDEX_WIDTH'(code)) begin
          reason_count_q[code] <= reason_count_next;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_count_q <= '0;
    end else begin
      for (int report_type = 0; report_type < REPORT_TYPES; report_type++) begin
        if (report_count_en && report_index == REPORT_INDEX_WIDTH'(report_type)) begin
          report_count_q[report_type] <= report_count_next;
        end
      end
    end
  end

  // EVENT COUNTERS
  logic [COUNTER_WIDTH-1:0] unknown_count_q;
  logic [COUNTER_WIDTH-1:0] overfill_count_q;
  logic [COUNTER_WIDTH-1:0] drop_count_q;
  logic [COUNTER_WIDTH-1:0] malformed_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unknown_count_q       <= '0;
      overfill_count_q      <= '0;
      drop_count_q          <= '0;
      walker_cancel_count_q <= '0;
      malformed_count_q     <= '0;
    end else begin
      if (report_a1 && unknown_a1) unknown_count_q <= unknown_count_q + 1'b1;
      if (otable_audit_overfill_a1) overfill_count_q <= overfill_count_q + 1'b1;
      if (record_drop) drop_count_q <= drop_count_q + 1'b1;
      if (cancel_a1) walker_cancel_count_q <= walker_cancel_count_q + 1'b1;
      if (report_a1 && malformed_a1) malformed_count_q <= malformed_count_q + 1'b1;
    end
  end

  // COUNTER READ
  // The value is registered, so it follows the index by one cycle.
  logic [COUNTER_WIDTH-1:0] counter_value;

  always_comb begin
    counter_value = '0;
    if (int'(regs_audit_counter_index) < REASON_COUNTERS) begin
      counter_value = reason_count_q[regs_audit_counter_index[REASON_INDEX_WIDTH-1:0]];
    end else if (int'(regs_audit_counter_index) < REPORT_COUNTER_BASE + REPORT_TYPES) begin
      counter_value = report_count_q[REPORT_INDEX_WIDTH'(int'(regs_audit_counter_index)
                                                         - REPORT_COUNTER_BASE)];
    end else begin
      unique case (int'(regs_audit_counter_index))
        COUNTER_UNKNOWN:        counter_value = unknown_count_q;
        COUNTER_OVERFILLS:      counter_value = overfill_count_q;
        COUNTER_DROPS:          counter_value = drop_count_q;
        COUNTER_WALKER_CANCELS: counter_value = walker_cancel_count_q;
        COUNTER_MALFORMED:      counter_value = malformed_count_q;
        default:                counter_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) audit_regs_counter_value <= '0;
    else audit_regs_counter_value <= counter_value;
  end

endmodule
