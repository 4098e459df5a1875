localparam int unsigned STALL_FIRST_ACCOUNT = 3;
localparam int unsigned STALL_SECOND_ACCOUNT = 4;

int unsigned stall_walking_reads;

// The scoreboard judges every STATUS value read here.
task automatic stall_poll(int unsigned polls);
  logic [31:0] status;
  for (int unsigned poll = 0; poll < polls; poll++) begin
    wait_cycles(3 * PHASES);
    reg_read(REG_STATUS, status);
    if (status[STATUS_WALKING]) stall_walking_reads++;
  end
endtask

task automatic test_walk_kill_stall();
  logic [63:0] next_id = 64'd50000;
  logic [63:0] id;
  longint unsigned first_cancel;
  longint unsigned expected;
  longint unsigned sent_before;
  longint unsigned stalls_before;

  start_gate();
  start_of_day(8, 8, 4);

  // TRADED POOL AND TWO ACCOUNTS TO KILL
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
    void'(send_new(0, STALL_FIRST_ACCOUNT, 2, 1'b0, id, good_price(2), good_quantity(2, 1)));
    id = exposure_id_in_set(2, set, next_id);
    next_id = id + 1;
    void'(send_new(2, STALL_SECOND_ACCOUNT, 4, 1'b1, id, good_price(4), good_quantity(4, 1)));
  end
  wait_sources_idle();
  wait_cycles(60);

  // FIRST KILL WITH REPORTS AND ORDERS FLOWING
  walk_load = WALK_HALF_LOAD;
  walk_feed_on = 1'b1;
  walk_feed();
  wait_cycles(10 * PHASES);
  stalls_before = report_stall_cycles;
  first_cancel  = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(STALL_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  while (gate_cancels_seen < first_cancel + 3) @(posedge clk);

  // SECOND KILL WHILE EGRESS IS STALLED
  // The skid buffer fills with orders and gate cancels, so the second kill meets a walk whose
  // cancels cannot leave.
  u_egress_sink.stall = 1'b1;
  wait_cycles(2);
  sent_before = gate_cancels_seen;
  stall_poll(6);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(STALL_SECOND_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  stall_poll(20);
  if (gate_cancels_seen != sent_before) tb_error("gate cancel sent while egress was stalled");

  // RELEASE
  u_egress_sink.stall = 1'b0;
  stall_poll(2);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  expected = 2 * OPEN_SETS;
  if (gate_cancels_seen - first_cancel != expected)
    tb_error($sformatf(
             "%0d gate cancels for the two kills, expected %0d",
             gate_cancels_seen - first_cancel,
             expected
             ));
  walker_check_order("second kill with egress stalled", first_cancel, 1);
  if (report_stall_cycles != stalls_before)
    tb_error($sformatf("report stream stalled for %0d cycles", report_stall_cycles - stalls_before
             ));
  walk_check_reports("kill during a stalled walk");

  // A THIRD KILL AT ONCE AFTER THE SECOND, BOTH UNDER STALL
  walk_feed_on = 1'b0;
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(STALL_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain(100);
  for (int unsigned set = 0; set < OPEN_SETS; set += 2) begin
    id = exposure_id_in_set(3, set, next_id);
    next_id = id + 1;
    void'(send_new(3, STALL_FIRST_ACCOUNT, 5, 1'b0, id, good_price(5), good_quantity(5, 1)));
  end
  wait_sources_idle();
  wait_cycles(60);
  walk_feed_on = 1'b1;
  u_egress_sink.stall = 1'b1;
  first_cancel = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_SESSION, 32'd1 << 3);
  wait_cycles(5 * PHASES);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  stall_poll(10);
  u_egress_sink.stall = 1'b0;
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen - first_cancel != OPEN_SETS / 2)
    tb_error($sformatf(
             "%0d gate cancels for the session kill, expected %0d",
             gate_cancels_seen - first_cancel,
             OPEN_SETS / 2
             ));
  walker_check_order("two kills under stall", first_cancel, 1);

  walk_feed_on = 1'b0;
  tb_note($sformatf("%0d STATUS reads showed a walk", stall_walking_reads));
  drain();
  final_checks();
endtask
