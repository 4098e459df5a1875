localparam int unsigned SINKS_FIRST_ACCOUNT = 3;  // killed by account
localparam int unsigned SINKS_SECOND_SESSION = 2;  // killed by session
localparam int unsigned SINKS_SECOND_ACCOUNT = 4;
localparam int unsigned SINKS_QUIET_ACCOUNT = 6;  // rewritten through the table window
localparam int unsigned SINKS_QUIET_SESSION = 3;
localparam int unsigned SINKS_STAGED_ACCOUNTS = 4;
localparam int unsigned SINKS_STALL_POLLS = 12;
localparam longint unsigned SINKS_WRAP_AHEAD = 1200;  // ns before the tod wraps

logic [63:0] sinks_quiet_id;

// Orders of two accounts in every open-order set, the traded pool of the walk feed, and one entry
// of an account that no kill covers.
task automatic sinks_open_day(ref logic [63:0] next_id);
  logic [63:0] id;
  for (int unsigned index = 0; index < WALK_POOL_ORDERS; index++) begin
    walk_pool_id[index] = exposure_id_in_set(1, index + 1, next_id);
    next_id = walk_pool_id[index] + 1;
    void'(send_new(
        1, WALK_TRADED_ACCOUNT, 1, 1'b0, walk_pool_id[index], good_price(1), good_quantity(1, 100)
    ));
  end
  for (int unsigned set = 0; set < OPEN_SETS; set++) begin
    id = exposure_id_in_set(0, set, next_id);
    next_id = id + 1;
    void'(send_new(0, SINKS_FIRST_ACCOUNT, 2, 1'b0, id, good_price(2), good_quantity(2, 1)));
    id = exposure_id_in_set(SINKS_SECOND_SESSION, set, next_id);
    next_id = id + 1;
    void'(send_new(
        SINKS_SECOND_SESSION, SINKS_SECOND_ACCOUNT, 4, 1'b1, id, good_price(4), good_quantity(4, 1)
    ));
  end
  sinks_quiet_id = exposure_id_in_set(SINKS_QUIET_SESSION, 0, next_id);
  next_id = sinks_quiet_id + 1;
  void'(send_new(
      SINKS_QUIET_SESSION,
      SINKS_QUIET_ACCOUNT,
      3,
      1'b0,
      sinks_quiet_id,
      good_price(
          3
      ),
      good_quantity(
          3, 2)
  ));
  wait_sources_idle();
  wait_cycles(60);
endtask

// Account rows staged with new limits that the traffic of this test never reaches.
task automatic sinks_stage_accounts();
  account_row_t account;
  int unsigned  step;
  for (int unsigned index = 0; index < SINKS_STAGED_ACCOUNTS; index++) begin
    step = 1000 * (index + 1);
    account = account_config[index];
    account.credit_limit = account.credit_limit - 96'(step);
    account_config[index] = account;
    table_stage_ok(TABLE_ACCOUNT, index, image_t'(account));
  end
endtask

// The time of day is moved to just before its wrap, and every reference price is stamped again
// so that the age check of later orders runs across the wrap.
task automatic sinks_near_wrap();
  u_tod.set_near_wrap(64'(SINKS_WRAP_AHEAD));
  wait_cycles(2);
  for (int unsigned index = 0; index < day_instruments; index++)
    void'(send_reference(index, reference_price[index]));
  wait_sources_idle();
endtask

// Every STATUS read is judged by the scoreboard, which fails one that shows no walk while more
// gate cancels are due than the queue and the port can hold.
task automatic sinks_poll(int unsigned polls, longint unsigned sent_before, string name);
  logic [31:0] status;
  for (int unsigned poll = 0; poll < polls; poll++) begin
    wait_cycles(3 * PHASES);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_WALKING])
      tb_error($sformatf("%s: STATUS.walking 0 with both sinks stalled", name));
  end
  if (gate_cancels_seen != sent_before)
    tb_error($sformatf("%s: gate cancel sent with egress stalled", name));
endtask

// The quiet entry is read and written back unchanged with the gate disabled. A kill bit is set,
// so the WRITE starts another lap, which marks nothing for it.
task automatic sinks_rewrite_quiet(string name);
  image_t image;
  logic [1:0] resp;
  int unsigned set;
  int unsigned way;
  if (!model.order_place(8'(SINKS_QUIET_SESSION), sinks_quiet_id, set, way)) begin
    tb_error($sformatf("%s: quiet entry not open in the model", name));
    return;
  end
  set_enable(1'b0);
  table_read(TABLE_OPEN_ORDER, set, image, resp, way);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: READ of the quiet entry refused", name));
  table_write(TABLE_OPEN_ORDER, set, image, resp, way);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: WRITE of the quiet entry refused", name));
  set_enable(1'b1);
endtask

task automatic sinks_release(bit audit_first);
  if (audit_first) begin
    u_audit_sink.stall = 1'b0;
    wait_cycles(10 * PHASES);
    u_egress_sink.stall = 1'b0;
  end else begin
    u_egress_sink.stall = 1'b0;
    wait_cycles(10 * PHASES);
    u_audit_sink.stall = 1'b0;
  end
endtask

task automatic test_walk_sinks_stalled();
  logic [63:0] next_id = 64'd130000;
  int unsigned first_cancel;
  int unsigned seed;
  longint unsigned sent_before;
  longint unsigned stalls_before;
  bit audit_first;
  logic [1:0] resp;

  start_gate();
  start_of_day(8, 8, 4);
  sinks_open_day(next_id);
  model.start_history();
  sinks_stage_accounts();
  sinks_near_wrap();

  // BOTH SINKS STALLED UNDER A WALK
  walk_load = WALK_HALF_LOAD;
  walk_feed_on = 1'b1;
  walk_feed();
  wait_cycles(6 * PHASES);
  stalls_before = report_stall_cycles;
  first_cancel = u_scoreboard.gate_cancel_sets.size();
  u_egress_sink.stall = 1'b1;
  u_audit_sink.stall = 1'b1;
  sent_before = gate_cancels_seen;
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(SINKS_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  sinks_poll(SINKS_STALL_POLLS, sent_before, "first kill");

  // STATE READS, A COMMIT AND A SECOND KILL WHILE NOTHING LEAVES
  state_read_check(TABLE_OPEN_ORDER, 5, 0);
  state_read_check(TABLE_POSITION, 3, 0);
  state_read_check(TABLE_ACCOUNT_STATE, SINKS_FIRST_ACCOUNT, 0);
  commit(resp);
  if (resp !== RESP_OKAY) tb_error("COMMIT refused with both sinks stalled");
  wait_status_clear(STATUS_DRAINING);
  reg_write(REG_KILL_SESSION, 32'd1 << SINKS_SECOND_SESSION);
  sinks_poll(SINKS_STALL_POLLS, sent_before, "second kill");

  // A REARMING WRITE WHILE THE CANCEL QUEUE IS FULL
  sinks_rewrite_quiet("rearm");
  sinks_poll(SINKS_STALL_POLLS, sent_before, "rearm");

  // RELEASE IN EITHER ORDER
  // Odd seeds release the audit sink first and even seeds the egress sink.
  if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
  audit_first = seed[0];
  tb_note($sformatf(
          "releasing the %s sink first, %0d gate cancels due",
          audit_first ? string'("audit") : string'("egress"),
          model.gate_cancels_missing()
          ));
  sinks_release(audit_first);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen - sent_before != 2 * OPEN_SETS)
    tb_error($sformatf(
             "%0d gate cancels for the two kills, expected %0d",
             gate_cancels_seen - sent_before,
             2 * OPEN_SETS
             ));
  walker_check_order("both sinks stalled", first_cancel, 2);
  if (report_stall_cycles != stalls_before)
    tb_error($sformatf("report stream stalled for %0d cycles", report_stall_cycles - stalls_before
             ));
  walk_check_reports("both sinks stalled");

  // CLEAR AND TRADE AGAIN
  walk_feed_on = 1'b0;
  reg_write(REG_KILL_SESSION, 32'd0);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(SINKS_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain(100);
  default_traffic();
  u_egress_sink.ready_percent = 70;
  run_random_traffic(30, 70, 20);
  drain();
  final_checks();
endtask
