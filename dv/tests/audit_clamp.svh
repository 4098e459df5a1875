localparam int unsigned CLAMP_ACCOUNT = 3;
localparam int unsigned CLAMP_LONG_INSTRUMENT = 1;  // net near the top of the 48-bit range
localparam int unsigned CLAMP_SHORT_INSTRUMENT = 2;  // net at the bottom of it
localparam logic [47:0] CLAMP_TOP = 48'h7fff_ffff_ffff;
localparam logic [47:0] CLAMP_BOTTOM = 48'h8000_0000_0000;

typedef struct {
  logic [63:0] id;
  bit is_report;
  logic [47:0] figure_before;
  logic [47:0] figure_after;
} clamp_expect_t;

audit_record_t clamp_records[$];

// Keeps every audit record of the clamp account, for checks by hand next to the model's.
task automatic clamp_watch_audit();
  fork
    begin
      logic [BEAT_WIDTH-1:0] beat0;
      bit mid;
      audit_record_t record;
      mid = 1'b0;
      forever begin
        @(posedge clk);
        if (!(m_audit_tvalid && m_audit_tready)) continue;
        if (!mid) begin
          beat0 = m_audit_tdata;
          mid   = 1'b1;
        end else begin
          record = {m_audit_tdata, beat0};
          mid = 1'b0;
          if (record.account == 16'(CLAMP_ACCOUNT)) clamp_records.push_back(record);
        end
      end
    end
  join_none
endtask

task automatic clamp_write_position(int unsigned instrument, int unsigned way,
                                    logic signed [47:0] net, logic [47:0] open_buy,
                                    logic [47:0] open_sell);
  position_entry_t position;
  logic [1:0] resp;
  position = '0;
  position.valid = 1'b1;
  position.account = 16'(CLAMP_ACCOUNT);
  position.instrument = 16'(instrument);
  position.net = net;
  position.open_buy = open_buy;
  position.open_sell = open_sell;
  table_write(TABLE_POSITION, int'(position_set_hash(16'(CLAMP_ACCOUNT), 16'(instrument))),
              image_t'(position), resp, way);
  if (resp !== RESP_OKAY) tb_error($sformatf("position of instrument %0d write refused", instrument));
endtask

// Worst-case positions beyond the 48-bit audit field come only from position rows written through
// the table window. Both figures of every record must saturate at 2^47 - 1, and a figure of
// exactly -2^47 must pass unchanged. No order can be accepted past 2^47 - 1, so the two orders that
// the reports name are placed on flat positions before the rows are written.
task automatic test_audit_clamp();
  account_row_t account;
  int unsigned long_set;
  int unsigned short_set;
  int unsigned short_way;
  logic [63:0] long_id = 64'd91000;
  logic [63:0] short_id = 64'd91001;
  logic [63:0] bottom_id = 64'd91002;
  logic [63:0] long_reject_id = 64'd91003;
  logic [63:0] short_reject_id = 64'd91004;
  clamp_expect_t expected[$];
  bit found;

  start_gate();
  start_of_day(8, 8, 4);
  clamp_watch_audit();

  // LIMITS AND ROWS
  account = account_config[CLAMP_ACCOUNT];
  account.long_limit = 48'hffff_ffff_ffff;
  account.short_limit = 48'hffff_ffff_ffff;
  account_config[CLAMP_ACCOUNT] = account;
  table_stage_ok(TABLE_ACCOUNT, CLAMP_ACCOUNT, image_t'(account));
  commit_and_drain();
  void'(send_new(0, CLAMP_ACCOUNT, CLAMP_LONG_INSTRUMENT, 1'b0, long_id,
                 good_price(CLAMP_LONG_INSTRUMENT), good_quantity(CLAMP_LONG_INSTRUMENT, 1)));
  void'(send_new(0, CLAMP_ACCOUNT, CLAMP_SHORT_INSTRUMENT, 1'b1, short_id,
                 good_price(CLAMP_SHORT_INSTRUMENT), good_quantity(CLAMP_SHORT_INSTRUMENT, 1)));
  wait_sources_idle();
  wait_cycles(4 * PHASES);
  set_enable(1'b0);
  wait_cycles(4 * PHASES);
  long_set = int'(position_set_hash(16'(CLAMP_ACCOUNT), 16'(CLAMP_LONG_INSTRUMENT)));
  short_set = int'(position_set_hash(16'(CLAMP_ACCOUNT), 16'(CLAMP_SHORT_INSTRUMENT)));
  short_way = short_set == long_set ? 1 : 0;
  clamp_write_position(CLAMP_LONG_INSTRUMENT, 0, 48'sh7fff_ffff_ff9b, 48'd100, 48'd0);
  clamp_write_position(CLAMP_SHORT_INSTRUMENT, short_way, 48'sh8000_0000_0000, 48'd0, 48'd50);
  set_enable(1'b1);
  wait_cycles(4 * PHASES);

  // ORDERS
  // The long position's worst case is exactly 2^47 - 1, so a buy is rejected by the long limit. The
  // short position's sell side starts 50 past it, and its buy side is -2^47.
  void'(send_new(0, CLAMP_ACCOUNT, CLAMP_LONG_INSTRUMENT, 1'b0, long_reject_id,
                 good_price(CLAMP_LONG_INSTRUMENT), good_quantity(CLAMP_LONG_INSTRUMENT, 1)));
  expected.push_back('{long_reject_id, 1'b0, CLAMP_TOP, CLAMP_TOP});
  void'(send_new(0, CLAMP_ACCOUNT, CLAMP_SHORT_INSTRUMENT, 1'b1, short_reject_id,
                 good_price(CLAMP_SHORT_INSTRUMENT), good_quantity(CLAMP_SHORT_INSTRUMENT, 1)));
  expected.push_back('{short_reject_id, 1'b0, CLAMP_TOP, CLAMP_TOP});
  void'(send_new(0, CLAMP_ACCOUNT, CLAMP_SHORT_INSTRUMENT, 1'b0, bottom_id,
                 good_price(CLAMP_SHORT_INSTRUMENT), good_quantity(CLAMP_SHORT_INSTRUMENT, 1)));
  expected.push_back('{bottom_id, 1'b0, CLAMP_BOTTOM, CLAMP_BOTTOM + 48'(
                     good_quantity(CLAMP_SHORT_INSTRUMENT, 1))});
  wait_sources_idle();
  wait_cycles(4 * PHASES);

  // REPORTS
  void'(send_fill(0, CLAMP_ACCOUNT, CLAMP_LONG_INSTRUMENT, long_id,
                  good_price(CLAMP_LONG_INSTRUMENT), good_quantity(CLAMP_LONG_INSTRUMENT, 1), 1'b1));
  expected.push_back('{long_id, 1'b1, CLAMP_TOP, CLAMP_TOP});
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, CLAMP_ACCOUNT, CLAMP_SHORT_INSTRUMENT,
                    short_id));
  expected.push_back('{short_id, 1'b1, CLAMP_TOP, CLAMP_TOP});
  wait_sources_idle();

  drain();
  foreach (expected[index]) begin
    found = 1'b0;
    foreach (clamp_records[record]) begin
      if (clamp_records[record].client_order_id != expected[index].id ||
          (clamp_records[record].kind == AUDIT_REPORT) != expected[index].is_report)
        continue;
      found = 1'b1;
      if (clamp_records[record].position_before !== expected[index].figure_before ||
          clamp_records[record].position_after !== expected[index].figure_after)
        tb_error($sformatf(
                 "id %0d %s: position figures %012h -> %012h, expected %012h -> %012h",
                 expected[index].id,
                 expected[index].is_report ? "report" : "verdict",
                 clamp_records[record].position_before,
                 clamp_records[record].position_after,
                 expected[index].figure_before,
                 expected[index].figure_after
                 ));
    end
    if (!found)
      tb_error($sformatf("no audit record of id %0d %s", expected[index].id,
                         expected[index].is_report ? "report" : "verdict"));
  end
  final_checks();
endtask
