localparam int unsigned SETTLE_ROUNDS = 2;
localparam int unsigned SETTLE_ACCOUNTS[SETTLE_ROUNDS] = '{2, 4};
localparam int unsigned SETTLE_SETS[SETTLE_ROUNDS] = '{4, 2};
localparam int unsigned SETTLE_GAPS[SETTLE_ROUNDS] = '{1, 6};  // empty sets above the entry's
localparam int unsigned SETTLE_IDLE[SETTLE_ROUNDS] = '{0, 8};  // idle windows before the WRITE

// Kills the round's account, waits for the entry's gate cancel, leaves the walker some idle windows
// and writes the entry back with both cancel flags clear. The WRITE starts another lap, so the walk
// marks the entry again before it ends, with no new kill, whatever the walker had passed.
task automatic settle_round(int unsigned round, ref logic [63:0] next_id);
  string name;
  logic [63:0] id;
  int unsigned account;
  int unsigned set;
  int unsigned upper_sets[$];
  int unsigned way;
  int unsigned from;
  longint unsigned window;
  image_t written;
  image_t image;
  order_entry_t entry;
  order_entry_t model_entry;
  logic [1:0] resp;
  bit passed;

  name = $sformatf("round %0d", round);
  account = SETTLE_ACCOUNTS[round];
  set = SETTLE_SETS[round];
  id = exposure_id_in_set(0, set, next_id);
  next_id = id + 1;
  void'(send_new(0, account, 1, 1'b0, id, good_price(1), good_quantity(1, 1)));
  for (int unsigned upper = set + 1 + SETTLE_GAPS[round]; upper < OPEN_SETS; upper++)
    upper_sets.push_back(upper);
  walker_open_in_sets(account, upper_sets, next_id);
  wait_sources_idle();
  wait_cycles(60);
  walk_find_way(TABLE_OPEN_ORDER, set, account, id, way);
  table_read(TABLE_OPEN_ORDER, set, written, resp, way);
  set_enable(1'b0);
  remark_feed_on = 1'b1;
  wait_cycles(4 * PHASES);

  // WRITE AROUND THE ENTRY'S SET
  from = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(account));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8 * PHASES);
  remark_until_set(name, from, set);
  window = walk_window_of(cycle) + 2;
  for (int unsigned index = 0; index < SETTLE_IDLE[round]; index++)
    walk_idle_window[window+index] = 1'b1;
  wait_cycles(PHASES * (SETTLE_IDLE[round] + 4));
  remark_write($sformatf("%s WRITE", name), set, way, written);
  remark_expect_walking(name);
  passed = 1'b0;
  for (int unsigned index = from; index < u_scoreboard.gate_cancel_sets.size(); index++)
    if (u_scoreboard.gate_cancel_sets[index] > set) passed = 1'b1;
  if (model.mark_open(0, id)) tb_error($sformatf("%s: the model left the mark open", name));

  // WALK TO ITS END
  remark_feed_on = 1'b0;
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (remark_cancels(0, id) != 2)
    tb_error($sformatf(
             "%s: %0d gate cancels of the rewritten entry, expected 2", name, remark_cancels(0, id)
             ));
  if (model.mark_open(0, id)) tb_error($sformatf("%s: the walk ended with the mark open", name));
  table_read(TABLE_OPEN_ORDER, set, image, resp, way);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: READ after the walk refused", name));
  entry = image[ORDER_ENTRY_WIDTH-1:0];
  void'(model.get_order(0, id, model_entry));
  if (!model.state_read_matches(
          image
      ) || !entry.cancel_requested || !entry.cancel_pending || entry.cancel_requested !==
          model_entry.cancel_requested || entry.cancel_pending !== model_entry.cancel_pending)
    tb_error($sformatf(
             "%s: entry read %0h after the walk, the model holds %0h", name, image, model_entry));
  tb_note($sformatf(
          "%s: %s at the WRITE, %0d gate cancels of the entry, %s after the walk",
          name,
          passed ? string'("walker past the set") : string'("walker at the set"),
          remark_cancels(
              0, id
          ),
          entry.cancel_requested ? string'("marked") : string'("unmarked")
          ));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  set_enable(1'b1);
endtask

task automatic test_walk_write_settle();
  logic [63:0] next_id = 64'd80000;
  start_gate();
  start_of_day(8, 8, 4);
  model.start_history();
  remark_feed_on = 1'b0;
  remark_feed();
  for (int unsigned round = 0; round < SETTLE_ROUNDS; round++) settle_round(round, next_id);
  drain();
  final_checks();
endtask
