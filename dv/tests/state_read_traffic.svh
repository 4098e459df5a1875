// TRAFFIC SCALE
// The traffic was sized for the 16 open-order sets of the test build. On larger tables the order ids
// and the traffic before the sweep grow with the sets, and the accounts and instruments with the
// square root of that ratio, so that the keys per state row and the share of rows in use stay as
// they are.
localparam int unsigned STATE_TEST_SETS = 16;
localparam int unsigned STATE_SCALE = OPEN_SETS > STATE_TEST_SETS ? OPEN_SETS / STATE_TEST_SETS : 1;
localparam int unsigned STATE_SIDE = 1 << ($clog2(STATE_SCALE) / 2);
localparam int unsigned STATE_ACCOUNTS = 6 * STATE_SIDE;
localparam int unsigned STATE_INSTRUMENTS = 6 * STATE_SIDE;
localparam int unsigned STATE_IDS = 48 * STATE_SCALE;  // per session
localparam int unsigned STATE_FILL_CYCLES = 600 * STATE_SCALE;  // traffic before the sweep

int unsigned state_reads_checked;
int unsigned state_rows_valid;

// A READ during traffic takes a free place among the events around it, so the image is compared
// with every value the row held while the access could be made. A READ refused for want of an
// idle window is checked by the scoreboard and tried again.
task automatic state_read_check(table_e id, int unsigned row, int unsigned way);
  image_t image;
  logic [1:0] resp;
  for (int unsigned tries = 0; tries < 4; tries++) begin
    table_read(id, row, image, resp, way);
    if (resp === RESP_OKAY) break;
  end
  if (resp !== RESP_OKAY) begin
    tb_error($sformatf("table %0d row %0d way %0d: READ refused four times", id, row, way));
    return;
  end
  if (!model.read_settled || !model.read_history_complete) begin
    tb_error($sformatf(
             "table %0d row %0d way %0d: the model kept no history for the READ", id, row, way));
    return;
  end
  state_reads_checked++;
  if (id == TABLE_ACCOUNT_STATE ? image != '0 : image[0]) state_rows_valid++;
  if (!model.state_read_matches(image)) begin
    string held;
    held = "";
    foreach (model.read_candidates[index])
    held = {held, $sformatf("\n  held %0h", model.read_candidates[index])};
    tb_error($sformatf(
             "table %0d row %0d way %0d: READ returned %0h, which the row never held while the READ was open%s",
             id,
             row,
             way,
             image,
             held
             ));
  end
endtask

task automatic test_state_read_traffic();
  bit sweep_done;
  longint unsigned sweep_start;
  longint unsigned orders_before;
  longint unsigned windows;

  start_gate();
  start_of_day(STATE_INSTRUMENTS, STATE_ACCOUNTS, 4);
  default_traffic();
  traffic.ids = STATE_IDS;
  model.start_history();
  state_reads_checked = 0;
  state_rows_valid = 0;
  sweep_done = 1'b0;

  // One order in every window, and a report in about half of them
  fork
    while (!sweep_done) begin
      while (u_order_source.items.size() > 2) @(posedge clk);
      void'(random_order(0));
      if ($urandom_range(99) < 50) void'(random_report(1));
    end
    begin
      wait_cycles(STATE_FILL_CYCLES);
      sweep_start   = cycle;
      orders_before = orders_seen;
      for (int unsigned set = 0; set < OPEN_SETS; set++)
      for (int unsigned way = 0; way < WAYS; way++) state_read_check(TABLE_OPEN_ORDER, set, way);
      for (int unsigned set = 0; set < POSITION_SETS; set++)
      for (int unsigned way = 0; way < WAYS; way++) state_read_check(TABLE_POSITION, set, way);
      for (int unsigned account = 0; account < ACCOUNTS; account++)
      state_read_check(TABLE_ACCOUNT_STATE, account, 0);
      windows = (cycle - sweep_start) / PHASES;
      if (orders_seen + 1 < orders_before + windows)
        tb_error($sformatf(
                 "%0d orders in the %0d windows of the sweep", orders_seen - orders_before, windows
                 ));
      sweep_done = 1'b1;
    end
  join

  drain();
  final_checks();
  tb_note($sformatf(
          "%0d state rows read during traffic, %0d of them in use, over %0d windows",
          state_reads_checked,
          state_rows_valid,
          windows
          ));
  if (state_reads_checked != WAYS * (OPEN_SETS + POSITION_SETS) + ACCOUNTS)
    tb_error("not every state row was read");
  if (state_rows_valid < 2 * OPEN_SETS) tb_error("too few rows in use to make the sweep useful");
endtask
