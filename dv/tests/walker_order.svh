task automatic test_walker_order();
  int unsigned high_sets[$] = '{4, 6, 8, 10, 12, 14, 15};
  int unsigned low_sets[$] = '{0, 1, 2, 3};
  int unsigned every_set[$];
  logic [63:0] next_id = 64'd30000;
  logic [63:0] id;
  longint unsigned accepted;
  longint unsigned start;
  logic [1:0] resp;
  int unsigned first_cancel;
  int unsigned expected;
  int tags[$];

  start_gate();
  start_of_day(8, 8, 4);
  kill_measure_write_latency();

  // ONE KILL, WITH ORDERS IN LOW SETS ARRIVING JUST BEFORE IT
  // The orders of sets 0 to 3 arrive in the last windows before the kill write is accepted, so
  // they apply after the walk has begun and must still leave in set order.
  walker_open_in_sets(2, high_sets, next_id);
  wait_cycles(40);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd2);
  wait_sources_idle();
  wait_cycles(2 * PHASES);
  start = cycle + 24;
  foreach (low_sets[index]) begin
    id = exposure_id_in_set(index, low_sets[index], next_id);
    next_id = id + 1;
    tags.push_back(send_new(
                   index,
                   2,
                   index,
                   1'b0,
                   id,
                   good_price(
                       index
                   ),
                   good_quantity(
                       index, 1
                   ),
                   ANY_PHASE,
                   start + kill_write_latency - 13 + PHASES * index
                   ));
  end
  wait_until_cycle(start);
  u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, accepted);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  foreach (tags[index]) begin
    longint unsigned taken;
    wait_taken(tags[index], taken);
    if (taken > accepted)
      tb_error($sformatf(
               "order %0d arrived at %0d, after the kill accepted at %0d", index, taken, accepted));
  end
  expected = high_sets.size() + low_sets.size();
  if (gate_cancels_seen != expected)
    tb_error($sformatf("one kill: %0d gate cancels, expected %0d", gate_cancels_seen, expected));
  walker_check_order("one kill", 0, 0);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  drain(100);

  // A SECOND KILL IN THE MIDDLE OF THE WALK
  // Account 5 is killed once the walk of account 4 has passed set 8, so its orders in lower sets
  // are marked after one return through set 0.
  for (int unsigned set = 0; set < OPEN_SETS; set++) every_set.push_back(set);
  walker_open_in_sets(4, every_set, next_id);
  walker_open_in_sets(5, every_set, next_id);
  wait_cycles(40);
  first_cancel = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd4);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  while (u_scoreboard.gate_cancel_sets.size() == first_cancel ||
         u_scoreboard.gate_cancel_sets[$] < 8)
    @(posedge clk);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd5);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  expected += 2 * OPEN_SETS;
  if (gate_cancels_seen != expected)
    tb_error($sformatf("two kills: %0d gate cancels, expected %0d", gate_cancels_seen, expected));
  walker_check_order("kill during the walk", first_cancel, 1);

  drain();
  final_checks();
endtask
