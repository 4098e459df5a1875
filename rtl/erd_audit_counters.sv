// Event counters of the audit unit, sharing one incrementer across reasons, report types and events.
module erd_audit_counters
  import erd_pkg::*;
#(
    localparam int COUNTER_WIDTH = 32,
    localparam int COUNTER_INDEX_WIDTH = 8,
    localparam int STATIC_REASONS = int'(REASON_COLLAR) + 1,
    localparam int LOOP_REASONS = int'(REASON_ACCOUNT_RATE) - int'(REASON_DUPLICATE) + 1,
    localparam int SLOT_REPORT_TYPE = STATIC_REASONS + LOOP_REASONS,
    localparam int SLOT_UNKNOWN = SLOT_REPORT_TYPE + REPORT_TYPES,
    localparam int SLOT_OVERFILL = SLOT_UNKNOWN + 1,
    localparam int SLOT_WALKER_CANCEL = SLOT_UNKNOWN + 2,
    localparam int SLOT_MALFORMED = SLOT_UNKNOWN + 3,
    localparam int SLOTS = SLOT_UNKNOWN + 4,
    localparam int SLOT_WIDTH = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // One count per cycle through the shared incrementer, and the drops on their own
    input logic                  count_valid,
    input logic [SLOT_WIDTH-1:0] count_slot,
    input logic                  drop,

    output logic [COUNTER_WIDTH-1:0] walker_cancel_count,  // also the gate cancel sequence number

    input  logic [COUNTER_INDEX_WIDTH-1:0] regs_audit_counter_index,
    output logic [      COUNTER_WIDTH-1:0] audit_regs_counter_value
);

  localparam int WORD_BYTES = COUNTER_WIDTH / 8;

  // Counter indices of the register map are word offsets from the first reason counter.
  function automatic int word_of(logic [REG_ADDR_WIDTH-1:0] address);
    return (int'(address) - int'(REG_REASON_COUNT)) / WORD_BYTES;
  endfunction

  localparam int WORD_REPORT_TYPE = word_of(REG_REPORT_COUNT);
  localparam int WORD_UNKNOWN = word_of(REG_UNKNOWN_REPORTS);
  localparam int WORD_OVERFILLS = word_of(REG_OVERFILLS);
  localparam int WORD_DROPS = word_of(REG_AUDIT_DROPS);
  localparam int WORD_WALKER_CANCELS = word_of(REG_WALKER_CANCELS);
  localparam int WORD_MALFORMED = word_of(REG_MALFORMED_REPORTS);

  // COUNTERS
  // Only the defined reason codes have counters. The others read as zero, which is all they could
  // ever hold.
  logic [SLOTS-1:0][COUNTER_WIDTH-1:0] count_q;
  logic [COUNTER_WIDTH-1:0] count_next;
  logic [COUNTER_WIDTH-1:0] drop_count_q;

  assign count_next = count_q[count_slot] + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (count_valid && count_slot == SLOT_WIDTH'(slot)) count_q[slot] <= count_next;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_count_q <= '0;
    else if (drop) drop_count_q <= drop_count_q + 1'b1;
  end

  assign walker_cancel_count = count_q[SLOT_WALKER_CANCEL];

  // COUNTER READ
  // The value is registered, so it follows the index by one cycle.
  logic [COUNTER_WIDTH-1:0] counter_value;
  int word;

  always_comb begin
    word = int'(regs_audit_counter_index);
    counter_value = '0;
    if (word < STATIC_REASONS) begin
      counter_value = count_q[word];
    end else if (word >= int'(REASON_DUPLICATE) && word <= int'(REASON_ACCOUNT_RATE)) begin
      counter_value = count_q[word-int'(REASON_DUPLICATE)+STATIC_REASONS];
    end else if (word >= WORD_REPORT_TYPE && word < WORD_REPORT_TYPE + REPORT_TYPES) begin
      counter_value = count_q[word-WORD_REPORT_TYPE+SLOT_REPORT_TYPE];
    end else begin
      unique case (word)
        WORD_UNKNOWN:        counter_value = count_q[SLOT_UNKNOWN];
        WORD_OVERFILLS:      counter_value = count_q[SLOT_OVERFILL];
        WORD_DROPS:          counter_value = drop_count_q;
        WORD_WALKER_CANCELS: counter_value = count_q[SLOT_WALKER_CANCEL];
        WORD_MALFORMED:      counter_value = count_q[SLOT_MALFORMED];
        default:             counter_value = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) audit_regs_counter_value <= '0;
    else audit_regs_counter_value <= counter_value;
  end

endmodule
