// Opens one order of the account in each listed set.
task automatic walker_open_in_sets(int unsigned account, int unsigned sets[$],
                                   ref logic [63:0] next_id);
  logic [63:0] id;
  foreach (sets[index]) begin
    id = exposure_id_in_set(index % 4, sets[index], next_id);
    next_id = id + 1;
    void'(send_new(
        index % 4,
        account,
        index % 6,
        index[0],
        id,
        good_price(
            index % 6
        ),
        good_quantity(
            index % 6, 1)
    ));
  end
  wait_sources_idle();
endtask

// The gate cancels since `from` must leave in ascending set order, with at most `wraps` returns
// to a lower set.
task automatic walker_check_order(string name, int unsigned from, int unsigned wraps);
  int unsigned returns;
  string order;
  returns = 0;
  order   = "";
  for (int unsigned index = from; index < u_scoreboard.gate_cancel_sets.size(); index++) begin
    order = {order, $sformatf(" %0d", u_scoreboard.gate_cancel_sets[index])};
    if (index > from &&
        u_scoreboard.gate_cancel_sets[index] < u_scoreboard.gate_cancel_sets[index-1])
      returns++;
  end
  if (returns > wraps)
    tb_error($sformatf(
             "%s: gate cancels went back to a lower set %0d times, %0d allowed, sets%s",
             name,
             returns,
             wraps,
             order
             ));
endtask

localparam int unsigned WALKER_END_SLACK = 20;  // cycles from the last visit's slot

task automatic test_walker_stall();
  int unsigned sets[$] = '{1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15};
  logic [63:0] next_id = 64'd20000;
  logic [31:0] status;
  longint unsigned stalled_at;
  longint unsigned lap_end;

  start_gate();
  start_of_day(8, 8, 4);
  walker_open_in_sets(3, sets, next_id);
  wait_cycles(40);

  // KILL, THEN EGRESS STALLED AFTER TWO GATE CANCELS
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd3);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("STATUS.walking not set after the kill");
  while (gate_cancels_seen < 2) @(posedge clk);
  u_egress_sink.stall = 1'b1;
  stalled_at = cycle;

  // More cancels are due than the skid buffer holds, so the walk cannot end while egress waits.
  for (int unsigned poll = 0; poll < 60; poll++) begin
    wait_cycles(16);
    reg_read(REG_STATUS, status);
    if (model.gate_cancels_missing() <= SKID_DEPTH / 2 + 1)
      tb_error($sformatf(
               "only %0d gate cancels due with egress stalled", model.gate_cancels_missing()));
    if (!status[STATUS_WALKING]) begin
      tb_error($sformatf(
               "STATUS.walking 0 %0d cycles into the egress stall with %0d gate cancels still due",
               cycle - stalled_at,
               model.gate_cancels_missing()
               ));
      break;
    end
  end

  // RELEASE
  u_egress_sink.stall = 1'b0;
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen != sets.size())
    tb_error($sformatf(
             "%0d gate cancels once the walk ended, expected %0d", gate_cancels_seen, sets.size()));
  walker_check_order("one kill", 0, 0);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain(100);

  // A WALK THAT ENDS WITH EGRESS STALLED
  // Three cancels fit the cancel queue, so the walk can end while all of them still wait there.
  // With fewer than four cancels queued the walker needs no credit, so its last visit is back by
  // tr + 4 x OPEN_SETS + 20, and the stall is held at least that long.
  walker_open_in_sets(6, '{2, 8, 13}, next_id);
  wait_cycles(40);
  u_egress_sink.stall = 1'b1;
  stalled_at = cycle;
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd6);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  lap_end = cycle + longint'(PHASES * OPEN_SETS + WALKER_END_SLACK);
  for (int unsigned poll = 0; poll < 40 || cycle < lap_end; poll++) begin
    wait_cycles(16);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_WALKING]) begin
      tb_error($sformatf(
               "STATUS.walking 0 %0d cycles after a kill with egress stalled and %0d gate cancels not sent",
               cycle - stalled_at,
               model.gate_cancels_missing()
               ));
      break;
    end
  end
  u_egress_sink.stall = 1'b0;
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen != sets.size() + 3)
    tb_error(
        $sformatf(
        "%0d gate cancels after the second walk, expected %0d", gate_cancels_seen, sets.size() + 3
        ));
  reg_write(REG_KILL_ACCOUNT, 32'd0);

  drain();
  final_checks();
endtask
