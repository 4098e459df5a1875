localparam int unsigned REMARK_FIRST_ACCOUNT = 2;
localparam int unsigned REMARK_EXTEND_ACCOUNT = 3;  // holds no order
localparam int unsigned REMARK_SECOND_ACCOUNT = 4;
localparam int unsigned REMARK_FIRST_SET = 0;
localparam int unsigned REMARK_SECOND_SET = 1;
localparam int unsigned REMARK_PASSED_SET = 3;
localparam int unsigned REMARK_WAIT_WINDOWS = 12;
localparam int unsigned REMARK_STEPS = 40;

bit remark_feed_on;

// An unknown report in every window that is not marked idle keeps the walker where it is.
task automatic remark_feed();
  fork
    forever begin
      longint unsigned window;
      wait_phase(PHASES - 1);
      window = walk_window_of(cycle + 1) + 1;
      if (!remark_feed_on || walk_idle_window.exists(window)) continue;
      void'(send_answer(
          REPORT_ACK,
          ORDER_NEW,
          1,
          5,
          1,
          64'hbeef_0000 + 64'(window),
          0,
          0,
          1,
          walk_window_start(
              window) + 1
      ));
    end
  join_none
endtask

// Leaves one window at a time idle until a gate cancel since `from` is of set `set` or above.
task automatic remark_until_set(string name, int unsigned from, int unsigned set);
  for (int unsigned step = 0; step < REMARK_STEPS; step++) begin
    longint unsigned window = walk_window_of(cycle) + 2;
    walk_idle_window[window] = 1'b1;
    wait_cycles(PHASES * REMARK_WAIT_WINDOWS);
    walk_idle_window.delete(window);
    for (int unsigned index = from; index < u_scoreboard.gate_cancel_sets.size(); index++)
    if (u_scoreboard.gate_cancel_sets[index] >= set) return;
  end
  tb_error($sformatf(
           "%s: no gate cancel of set %0d or above after %0d idle windows", name, set, REMARK_STEPS
           ));
endtask

function automatic int unsigned remark_cancels(int unsigned session, logic [63:0] id);
  int unsigned count = 0;
  foreach (u_scoreboard.egress_cancel_key[number])
  if (u_scoreboard.egress_cancel_key[number] == {8'(session), id}) count++;
  return count;
endfunction

task automatic remark_expect_walking(string name);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error($sformatf("%s: walk ended at full report load", name));
endtask

task automatic remark_end(string name, int unsigned from, int unsigned expected,
                          int unsigned wraps);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen - from != expected)
    tb_error($sformatf(
             "%s: %0d gate cancels, expected %0d", name, gate_cancels_seen - from, expected));
  walker_check_order(name, from, wraps);
endtask

task automatic remark_write(string name, int unsigned set, int unsigned way, image_t image);
  logic [1:0] resp;
  walk_write_case(name, TABLE_OPEN_ORDER, set, way, image, '{2}, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: WRITE refused", name));
endtask

task automatic test_walk_write_remark();
  logic [63:0] next_id = 64'd60000;
  logic [63:0] first_id;
  logic [63:0] second_id;
  int unsigned first_way;
  int unsigned second_way;
  int unsigned upper_sets[$];
  int unsigned from;
  image_t first_image;
  image_t second_image;
  image_t image;
  order_entry_t entry;
  logic [1:0] resp;

  start_gate();
  start_of_day(8, 8, 4);

  // OPEN ORDERS
  // Each killed account has one order in the set named for it and one in every set above.
  first_id = exposure_id_in_set(0, REMARK_FIRST_SET, next_id);
  next_id  = first_id + 1;
  void'(send_new(0, REMARK_FIRST_ACCOUNT, 1, 1'b0, first_id, good_price(1), good_quantity(1, 1)));
  for (int unsigned set = REMARK_FIRST_SET + 1; set < OPEN_SETS; set++) upper_sets.push_back(set);
  walker_open_in_sets(REMARK_FIRST_ACCOUNT, upper_sets, next_id);
  second_id = exposure_id_in_set(0, REMARK_SECOND_SET, next_id);
  next_id   = second_id + 1;
  void'(send_new(0, REMARK_SECOND_ACCOUNT, 2, 1'b1, second_id, good_price(2), good_quantity(2, 1)));
  upper_sets.delete();
  for (int unsigned set = REMARK_SECOND_SET + 1; set < OPEN_SETS; set++) upper_sets.push_back(set);
  walker_open_in_sets(REMARK_SECOND_ACCOUNT, upper_sets, next_id);
  wait_sources_idle();
  wait_cycles(60);

  walk_find_way(TABLE_OPEN_ORDER, REMARK_FIRST_SET, REMARK_FIRST_ACCOUNT, first_id, first_way);
  table_read(TABLE_OPEN_ORDER, REMARK_FIRST_SET, first_image, resp, first_way);
  walk_find_way(TABLE_OPEN_ORDER, REMARK_SECOND_SET, REMARK_SECOND_ACCOUNT, second_id, second_way);
  table_read(TABLE_OPEN_ORDER, REMARK_SECOND_SET, second_image, resp, second_way);
  set_enable(1'b0);
  remark_feed_on = 1'b1;
  remark_feed();
  wait_cycles(4 * PHASES);

  // WRITE WHILE THE WALKER IS STILL BEHIND THE ENTRY
  // The walker has marked the entry and may not have left its set yet. A new kill after the
  // WRITE starts another full lap, so a later visit must reach the entry and mark it again.
  from = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(REMARK_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8 * PHASES);
  remark_until_set("first walk", from, REMARK_FIRST_SET);
  if (remark_cancels(0, first_id) != 1)
    tb_error($sformatf(
             "first walk: %0d gate cancels of the entry in set %0d before the WRITE",
             remark_cancels(
                 0, first_id
             ),
             REMARK_FIRST_SET
             ));
  remark_write("WRITE clearing the first mark", REMARK_FIRST_SET, first_way, first_image);
  remark_expect_walking("first walk");
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(REMARK_EXTEND_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  remark_feed_on = 1'b0;
  remark_end("first walk", from, OPEN_SETS + 1, 1);
  if (remark_cancels(0, first_id) != 2)
    tb_error($sformatf(
             "first walk: %0d gate cancels of the rewritten entry, expected 2",
             remark_cancels(
                 0, first_id
             )
             ));
  table_read(TABLE_OPEN_ORDER, REMARK_FIRST_SET, image, resp, first_way);
  entry = image[ORDER_ENTRY_WIDTH-1:0];
  if (!entry.valid || entry.client_order_id != first_id || !entry.cancel_requested ||
      !entry.cancel_pending)
    tb_error($sformatf("first walk: rewritten entry not marked again: %0h", image));

  // WRITE AFTER THE WALKER HAS PASSED THE ENTRY
  // The WRITE starts another lap, which comes back through set 0 to the entry and marks it again.
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(REMARK_FIRST_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  wait_cycles(4 * PHASES);
  remark_feed_on = 1'b1;
  wait_cycles(4 * PHASES);
  from = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(REMARK_SECOND_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8 * PHASES);
  remark_until_set("second walk", from, REMARK_PASSED_SET);
  if (remark_cancels(0, second_id) != 1)
    tb_error($sformatf(
             "second walk: %0d gate cancels of the entry in set %0d before the WRITE",
             remark_cancels(
                 0, second_id
             ),
             REMARK_SECOND_SET
             ));
  remark_write("WRITE clearing a passed mark", REMARK_SECOND_SET, second_way, second_image);
  remark_expect_walking("second walk");
  remark_feed_on = 1'b0;
  remark_end("second walk", from, OPEN_SETS - REMARK_SECOND_SET + 1, 1);
  if (remark_cancels(0, second_id) != 2)
    tb_error($sformatf(
             "second walk: %0d gate cancels of the rewritten entry, expected 2",
             remark_cancels(
                 0, second_id
             )
             ));
  table_read(TABLE_OPEN_ORDER, REMARK_SECOND_SET, image, resp, second_way);
  entry = image[ORDER_ENTRY_WIDTH-1:0];
  if (!entry.valid || entry.client_order_id != second_id || !entry.cancel_requested ||
      !entry.cancel_pending)
    tb_error($sformatf("second walk: rewritten entry not marked again: %0h", image));

  drain();
  final_checks();
endtask
