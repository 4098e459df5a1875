localparam int unsigned AUDIT_FIFO_BEATS = 16;
localparam int unsigned AUDIT_FIFO_SETTLE = 64;  // cycles for every record of a step to be written
localparam int unsigned AUDIT_FIFO_FIRST_BURST = 10;

typedef struct packed {
  logic [1:0]  kind;
  logic        gap;
  logic [31:0] sequence_number;
} audit_entry_t;

audit_entry_t audit_fifo_seen[$];
audit_entry_t audit_fifo_expected[$];
longint unsigned audit_fifo_orders;
longint unsigned audit_fifo_reports;
logic [63:0] audit_fifo_next_id = 64'd170000;

// Records every audit record as it leaves, in order.
task automatic audit_fifo_watch();
  fork
    begin
      bit mid = 1'b0;
      logic [BEAT_WIDTH-1:0] beat0;
      audit_record_t record;
      audit_entry_t entry;
      forever begin
        @(posedge clk);
        if (!(m_audit_tvalid && m_audit_tready)) continue;
        if (!mid) begin
          beat0 = m_audit_tdata;
          mid   = 1'b1;
        end else begin
          record = {m_audit_tdata, beat0};
          entry.kind = record.kind;
          entry.gap = record.gap;
          entry.sequence_number = record.sequence_number;
          audit_fifo_seen.push_back(entry);
          mid = 1'b0;
        end
      end
    end
  join_none
endtask

function automatic void audit_fifo_keep(logic [1:0] kind, longint unsigned sequence_number,
                                        bit gap);
  audit_entry_t entry;
  entry.kind = kind;
  entry.gap = gap;
  entry.sequence_number = 32'(sequence_number);
  audit_fifo_expected.push_back(entry);
endfunction

// Opens the sink for exactly `beats` transfers, one cycle of ready at a time, from negative edges
// so that the sink samples each change at the next rising edge.
task automatic audit_fifo_take(int unsigned beats);
  longint unsigned target;
  target = u_audit_sink.beats + longint'(beats);
  forever begin
    @(negedge clk);
    if (u_audit_sink.beats >= target) break;
    u_audit_sink.stall = 1'b0;
    @(negedge clk);
    u_audit_sink.stall = 1'b1;
  end
  if (u_audit_sink.beats != target)
    tb_error($sformatf("audit sink took %0d beats, meant %0d", u_audit_sink.beats + longint'(beats) - target,
                       beats));
endtask

task automatic audit_fifo_hold();
  @(negedge clk);
  u_audit_sink.stall = 1'b1;
endtask

task automatic audit_fifo_check_drops(logic [31:0] expected, string step);
  logic [31:0] drops;
  reg_read(REG_AUDIT_DROPS, drops);
  if (drops !== expected)
    tb_error($sformatf("%s: AUDIT_DROPS %0d, expected %0d", step, drops, expected));
endtask

// An accepted order whose verdict gives one record. Returns its sequence number.
function automatic longint unsigned audit_fifo_order(int phase = ANY_PHASE,
                                                     longint unsigned at_cycle = 0);
  audit_fifo_next_id++;
  void'(send_new(0, 0, 0, 1'b0, audit_fifo_next_id, good_price(0), good_quantity(0, 1), phase,
                 at_cycle));
  audit_fifo_orders++;
  return audit_fifo_orders - 1;
endfunction

// A report for no open order, which changes nothing and gives one record.
function automatic longint unsigned audit_fifo_report(int phase = ANY_PHASE,
                                                      longint unsigned at_cycle = 0);
  void'(send_answer(REPORT_ACK, ORDER_NEW, 1, 1, 1, 64'hdead_0000 + 64'(audit_fifo_reports), 0, 0,
                    phase, at_cycle));
  audit_fifo_reports++;
  return audit_fifo_reports - 1;
endfunction

task automatic audit_fifo_settle();
  wait_sources_idle();
  wait_cycles(AUDIT_FIFO_SETTLE);
endtask

// An order and a report placed in given cycles of one window or of adjacent windows. The earlier
// event applies first (the report when they share a cycle), so with room for one record, only the
// earlier one's record is written.
task automatic audit_fifo_pair(int order_offset, int report_offset, bit gap, string step,
                               ref logic [31:0] drops);
  longint unsigned window;
  longint unsigned order_sequence;
  longint unsigned report_sequence;
  window = cycle + 12;
  while (phase_of(window) != 0) window++;
  order_sequence = audit_fifo_order(phase_of(window + longint'(order_offset)),
                                    window + longint'(order_offset));
  report_sequence = audit_fifo_report(phase_of(window + longint'(report_offset)),
                                      window + longint'(report_offset));
  audit_fifo_settle();
  if (u_order_source.last_taken_cycle != window + longint'(order_offset) + 1 ||
      u_report_source.last_taken_cycle != window + longint'(report_offset))
    tb_error($sformatf("%s: order taken at %0d and report at %0d, placed at %0d and %0d", step,
                       u_order_source.last_taken_cycle - 1, u_report_source.last_taken_cycle,
                       window + longint'(order_offset), window + longint'(report_offset)));
  if (report_offset <= order_offset) audit_fifo_keep(AUDIT_REPORT, report_sequence, gap);
  else audit_fifo_keep(AUDIT_VERDICT, order_sequence, gap);
  drops++;
  audit_fifo_check_drops(drops, step);
endtask

task automatic test_audit_fifo_depth();
  logic [31:0] drops;
  logic [31:0] cancels;
  longint unsigned sequence_number;

  start_gate();
  start_of_day(4, 4, 4);
  audit_fifo_watch();
  audit_fifo_orders = 0;
  audit_fifo_reports = 0;
  drops = 0;
  u_audit_sink.always_ready();
  u_egress_sink.always_ready();

  // STALL FROM AN EMPTY FIFO
  // Eight records fill the 16 beats, and the two after them are dropped.
  wait_cycles(AUDIT_FIFO_SETTLE);
  audit_fifo_hold();
  for (int unsigned index = 0; index < AUDIT_FIFO_FIRST_BURST; index++) begin
    sequence_number = audit_fifo_order();
    if (index < AUDIT_FIFO_BEATS / 2) audit_fifo_keep(AUDIT_VERDICT, sequence_number, 1'b0);
  end
  audit_fifo_settle();
  drops = AUDIT_FIFO_FIRST_BURST - AUDIT_FIFO_BEATS / 2;
  audit_fifo_check_drops(drops, "full from empty");

  // ONE BEAT FREE, THEN TWO
  audit_fifo_take(1);
  void'(audit_fifo_order());
  audit_fifo_settle();
  drops++;
  audit_fifo_check_drops(drops, "one beat free");
  audit_fifo_take(1);
  audit_fifo_keep(AUDIT_VERDICT, audit_fifo_order(), 1'b1);
  audit_fifo_settle();
  audit_fifo_check_drops(drops, "two beats free");

  // ROOM FOR ONE OF TWO EVENTS
  audit_fifo_take(2);
  audit_fifo_pair(1, 0, 1'b0, "report at phase 0, order at phase 1", drops);
  audit_fifo_take(2);
  audit_fifo_pair(0, 2, 1'b1, "order at phase 0, report at phase 2", drops);
  audit_fifo_take(2);
  audit_fifo_pair(1, 1, 1'b1, "order and report in one cycle", drops);
  audit_fifo_take(2);
  audit_fifo_pair(3, 4, 1'b1, "order at phase 3, report in the next window", drops);

  // GATE CANCELS WITH THE FIFO FULL
  // Every order so far is open on account 0, so a kill of the account makes a gate cancel for
  // each of them, and all their records are dropped.
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd0);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8);
  wait_status_clear(STATUS_WALKING);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  reg_read(REG_WALKER_CANCELS, cancels);
  if (cancels == 0) tb_error("the kill made no gate cancel");
  drops += cancels;
  audit_fifo_check_drops(drops, "gate cancels with the FIFO full");

  // RELEASE
  // Only the first record after the last drop carries the gap flag.
  @(negedge clk);
  u_audit_sink.always_ready();
  wait_cycles(AUDIT_FIFO_SETTLE);
  audit_fifo_keep(AUDIT_VERDICT, audit_fifo_order(), 1'b1);
  audit_fifo_settle();
  audit_fifo_keep(AUDIT_VERDICT, audit_fifo_order(), 1'b0);
  audit_fifo_settle();
  audit_fifo_keep(AUDIT_REPORT, audit_fifo_report(), 1'b0);
  audit_fifo_settle();
  audit_fifo_check_drops(drops, "after release");

  // The two report counters above the report types read 0.
  reg_read_check(REG_REPORT_COUNT + REG_ADDR_WIDTH'(4 * REPORT_TYPES), 32'd0, "REPORT_COUNT[6]");
  reg_read_check(REG_REPORT_COUNT + REG_ADDR_WIDTH'(4 * REPORT_TYPES + 4), 32'd0,
                 "REPORT_COUNT[7]");

  drain();
  final_checks();

  if (audit_fifo_seen.size() != audit_fifo_expected.size())
    tb_error($sformatf("%0d audit records seen, %0d expected", audit_fifo_seen.size(),
                       audit_fifo_expected.size()));
  foreach (audit_fifo_expected[index]) begin
    if (index >= audit_fifo_seen.size()) break;
    if (audit_fifo_seen[index] != audit_fifo_expected[index])
      tb_error($sformatf("audit record %0d: kind %0d seq %0d gap %0b, expected kind %0d seq %0d gap %0b",
                         index, audit_fifo_seen[index].kind,
                         audit_fifo_seen[index].sequence_number, audit_fifo_seen[index].gap,
                         audit_fifo_expected[index].kind,
                         audit_fifo_expected[index].sequence_number,
                         audit_fifo_expected[index].gap));
  end
  tb_note($sformatf("audit fifo: %0d records seen, %0d dropped", audit_fifo_seen.size(), drops));
endtask
