localparam int unsigned STUCK_STAGED_FIRST = 16;
localparam int unsigned STUCK_STAGED_ROWS = 12;
localparam int unsigned STUCK_AFTER_SETS = 6;  // sets with an order of the killed account after reset
localparam longint unsigned STUCK_CANCEL_LIMIT = 400;  // cycles from the kill to the reset

// An order, a report and a reference beat wait for the cycle in which the gate leaves reset, and
// a table command and an ID read are started in that cycle. The beats must be taken only in the
// cycle the streams open.
task automatic stuck_first_cycle(string name, output int order_tag, output int report_tag,
                                 output int ref_tag);
  longint unsigned rise;
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned accepted;
  release_reset();
  rise = cycle + 1;
  @(posedge clk);
  order_tag = send_new(0, 0, 0, 1'b0, 64'd131000, 40'sd1200, 32'd1, ANY_PHASE, rise + 2);
  report_tag =
      send_fill(0, 0, 0, 64'd131000, 40'sd1200, 32'd1, 1'b0, ORDER_NEW, ANY_PHASE, rise + 2);
  ref_tag = send_reference(1, 40'sd2400, 1'b0, rise + 2);
  wait_until_cycle(rise + 2);
  fork
    begin
      u_axil.write(REG_TABLE_COMMAND, 32'(COMMAND_READ), resp, accepted);
      if (resp !== RESP_SLVERR) tb_error($sformatf("%s: table command accepted during init", name));
    end
    begin
      u_axil.read(REG_ID, data, resp);
      if (data !== GATE_ID || resp !== RESP_OKAY)
        tb_error($sformatf("%s: ID read %08h during init", name, data));
    end
  join
  if (u_order_source.was_taken(
          order_tag
      ) || u_report_source.was_taken(
          report_tag
      ) || u_ref_source.was_taken(
          ref_tag
      ))
    tb_error($sformatf("%s: stream beat taken before init ended", name));
endtask

task automatic stuck_check_open(string name, int order_tag, int report_tag, int ref_tag);
  wait_streams_open();
  wait_sources_idle();
  if (u_order_source.taken_cycle[order_tag] != open_cycle ||
      u_report_source.taken_cycle[report_tag] != open_cycle ||
      u_ref_source.taken_cycle[ref_tag] != open_cycle)
    tb_error($sformatf("%s: held stream beats not taken in the cycle the streams opened", name));
endtask

task automatic stuck_check_cleared(string name);
  logic [31:0] status;
  image_t image;
  logic [1:0] resp;
  reg_read(REG_STATUS, status);
  if (status !== 32'(1 << STATUS_INIT_DONE))
    tb_error($sformatf("%s: STATUS %08h after init, expected init done alone", name, status));
  reg_read_check(REG_EPOCH, 32'd0, $sformatf("%s: EPOCH", name));
  reg_read_check(REG_KILL_SESSION, 32'd0, $sformatf("%s: KILL_SESSION", name));
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(SINKS_FIRST_ACCOUNT));
  reg_read_check(REG_KILL_ACCOUNT, 32'd0, $sformatf("%s: KILL_ACCOUNT", name));
  reg_read_check(REG_WALKER_CANCELS, 32'd0, $sformatf("%s: WALKER_CANCELS", name));
  reg_read_check(REG_AUDIT_DROPS, 32'd0, $sformatf("%s: AUDIT_DROPS", name));
  for (int unsigned index = 0; index < STUCK_STAGED_ROWS; index += 4) begin
    table_read(TABLE_INSTRUMENT, STUCK_STAGED_FIRST + index, image, resp);
    if (resp !== RESP_OKAY || image != '0)
      tb_error($sformatf(
               "%s: staged instrument %0d reads %0d, %h after reset",
               name,
               STUCK_STAGED_FIRST + index,
               resp,
               image[INSTRUMENT_ROW_WIDTH-1:0]
               ));
  end
endtask

task automatic test_reset_stalled_walk();
  logic [63:0] next_id = 64'd140000;
  logic [63:0] id;
  logic [1:0] resp;
  logic [1:0] command_resp;
  longint unsigned accepted;
  longint unsigned sent_before;
  logic [31:0] status;
  int order_tag;
  int report_tag;
  int ref_tag;

  start_gate();
  start_of_day(8, 8, 4);
  sinks_open_day(next_id);
  for (int unsigned index = 0; index < STUCK_STAGED_ROWS; index++)
    table_stage_ok(TABLE_INSTRUMENT, STUCK_STAGED_FIRST + index, image_t'(default_instrument(
                   STUCK_STAGED_FIRST + index)));

  // WALK WITH BOTH SINKS STALLED AND ITS CANCEL QUEUE FULL
  walk_load = WALK_HALF_LOAD;
  walk_feed_on = 1'b1;
  walk_feed();
  u_egress_sink.stall = 1'b1;
  u_audit_sink.stall  = 1'b1;
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(SINKS_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  // Orders fill the skid buffer ahead of the gate cancels, so the walk shows only in STATUS.
  wait_cycles(STUCK_CANCEL_LIMIT);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("STATUS.walking not set under the stalled walk");
  wait_cycles(20 * PHASES);

  // A DRAIN AND A WAITING COMMAND
  // A report in every window holds the READ back while the staged rows drain.
  walk_load = WALK_FULL_LOAD;
  wait_cycles(2 * PHASES);
  commit(resp);
  if (resp !== RESP_OKAY) tb_error("COMMIT refused under the stalled walk");
  table_address(TABLE_POSITION, 2);
  fork
    u_axil.write(REG_TABLE_COMMAND, 32'(COMMAND_READ), command_resp, accepted);
  join_none
  wait_cycles(3 * PHASES + $urandom_range(PHASES - 1));
  if (s_axil_bvalid) tb_error("READ answered with a report in every window");
  if (!m_audit_tvalid) tb_error("audit stream not holding a record at the reset");

  // RESET, THEN A RESET IN THE MIDDLE OF INIT
  walk_feed_on = 1'b0;
  assert_reset(3);
  stuck_first_cycle("stalled walk", order_tag, report_tag, ref_tag);
  wait_cycles(INIT_ROWS / 2 + $urandom_range(PHASES - 1));
  if (streams_open) tb_error("init over before the second reset");
  assert_reset(2);
  stuck_first_cycle("init", order_tag, report_tag, ref_tag);
  stuck_check_open("init", order_tag, report_tag, ref_tag);
  stuck_check_cleared("init");
  if (gate_cancels_seen != 0) tb_error("gate cancel sent after the reset");
  u_audit_sink.stall  = 1'b0;
  u_egress_sink.stall = 1'b0;

  // TRADING AND A STALLED WALK AGAIN
  start_of_day(8, 8, 4);
  for (int unsigned set = 0; set < STUCK_AFTER_SETS; set++) begin
    id = exposure_id_in_set(0, 2 * set + 1, next_id);
    next_id = id + 1;
    void'(send_new(0, SINKS_FIRST_ACCOUNT, 2, 1'b1, id, good_price(2), good_quantity(2, 1)));
  end
  wait_sources_idle();
  wait_cycles(60);
  u_egress_sink.stall = 1'b1;
  u_audit_sink.stall = 1'b1;
  sent_before = gate_cancels_seen;
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(SINKS_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(40 * PHASES);
  sinks_release(1'($urandom));
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen - sent_before != longint'(STUCK_AFTER_SETS))
    tb_error($sformatf(
             "%0d gate cancels after the reset, expected %0d",
             gate_cancels_seen - sent_before,
             STUCK_AFTER_SETS
             ));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain();
  final_checks();
endtask
