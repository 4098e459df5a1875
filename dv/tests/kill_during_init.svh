localparam int unsigned INIT_KILL_AFTER = 40;  // cycles after reset release
localparam int unsigned INIT_READ_ROW = 5;
localparam int unsigned INIT_READ_WAY = 2;
localparam int unsigned INIT_KILLED_SESSION = 1;
localparam int unsigned INIT_KILLED_ACCOUNT = 2;
localparam int unsigned INIT_ORDERS = 12;

longint unsigned init_open_offset;  // streams open this many cycles after the reset release
logic [63:0] init_next_id = 64'd70000;

task automatic init_release(output longint unsigned rise);
  release_reset();
  rise = cycle + 1;
endtask

task automatic init_expect_walking(string name);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (status[STATUS_INIT_DONE]) tb_error($sformatf("%s: init done too early", name));
  if (!status[STATUS_WALKING])
    tb_error($sformatf("%s: STATUS.walking is 0 after a kill during init", name));
endtask

// The READ is placed so that its TABLE_COMMAND write is accepted in the cycle the streams open,
// which is the first cycle after init. The row was never written since reset, so it reads empty.
task automatic init_first_read(string name, longint unsigned rise, table_e id, int unsigned row,
                               int unsigned way);
  longint unsigned accepted;
  logic [1:0] resp;
  image_t image;
  table_address(id, row, way);
  wait_until_cycle(rise + init_open_offset - kill_write_latency);
  u_axil.write(REG_TABLE_COMMAND, 32'(COMMAND_READ), resp, accepted);
  if (!streams_open || accepted != open_cycle)
    tb_error($sformatf("%s: READ accepted at %0d, streams open at %0d", name, accepted, open_cycle
             ));
  if (resp !== RESP_OKAY)
    tb_error($sformatf("%s: READ in the first cycle after init refused", name));
  access_read_data(id, image);
  if (image !== '0) tb_error($sformatf("%s: READ after init returned %0h", name, image));
  tb_note($sformatf("%s: READ accepted at %0d, streams open at %0d", name, accepted, open_cycle));
endtask

// No table holds an entry after init, so the walk sends nothing and must still end.
task automatic init_walk_ends(string name);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen != 0)
    tb_error($sformatf("%s: %0d gate cancels after init", name, gate_cancels_seen));
endtask

// Each order is checked by the model, and the reason counters by the test's own count.
task automatic init_orders(string name, logic [31:0] expected[REASON_COUNTERS]);
  logic [31:0] count;
  for (int unsigned index = 0; index < INIT_ORDERS; index++) begin
    int unsigned session = index % 4;
    int unsigned account = index % 6;
    int unsigned instrument = 1;
    void'(send_new(
        session,
        account,
        instrument,
        index[0],
        init_next_id++,
        good_price(
            instrument
        ),
        good_quantity(
            instrument, 1)
    ));
  end
  drain(100);
  for (int code = 0; code < REASON_COUNTERS; code++) begin
    reg_read(REG_REASON_COUNT + REG_ADDR_WIDTH'(4 * code), count);
    if (count !== expected[code])
      tb_error($sformatf(
               "%s: REASON_COUNT[%02h] %0d, expected %0d", name, code, count, expected[code]));
  end
endtask

task automatic test_kill_during_init();
  longint unsigned rise;
  logic [31:0] expected[REASON_COUNTERS];

  // FIRST START, TO MEASURE INIT
  wait_cycles(3);
  init_release(rise);
  wait_streams_open();
  init_open_offset = open_cycle - rise;
  kill_measure_write_latency();
  tb_note($sformatf("streams open %0d cycles after the reset release", init_open_offset));

  // KILL PIN DURING INIT
  assert_reset();
  init_release(rise);
  wait_until_cycle(rise + INIT_KILL_AFTER);
  #(HALF_PERIOD / 2);
  kill_pin = 1'b1;
  wait_cycles(6);
  @(negedge clk);
  kill_pin = 1'b0;
  init_expect_walking("kill pin");
  init_first_read("kill pin", rise, TABLE_OPEN_ORDER, INIT_READ_ROW, INIT_READ_WAY);
  init_walk_ends("kill pin");

  start_of_day(8, 8, 4);
  expected = '{default: 0};
  expected[REASON_KILL_GLOBAL] = INIT_ORDERS;
  init_orders("kill pin", expected);

  // OPEN ORDERS LEFT IN THE ARRAYS
  // The pin is low, so the global bit can be cleared. The orders opened now are still in the
  // arrays at the next reset, and init must clear them before the walk sees them.
  reg_write(REG_KILL_GLOBAL, 32'd0);
  wait_cycles(2 * PHASES);
  expected[REASON_NONE] = INIT_ORDERS;
  init_orders("after the kill is cleared", expected);

  // KILL REGISTERS DURING INIT
  assert_reset();
  init_release(rise);
  wait_until_cycle(rise + INIT_KILL_AFTER);
  reg_write(REG_KILL_SESSION, 32'd1 << INIT_KILLED_SESSION);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(INIT_KILLED_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  init_expect_walking("kill registers");
  init_first_read("kill registers", rise, TABLE_ACCOUNT_STATE, INIT_KILLED_ACCOUNT, 0);
  init_walk_ends("kill registers");

  start_of_day(8, 8, 4);
  expected = '{default: 0};
  for (int unsigned index = 0; index < INIT_ORDERS; index++) begin
    if (index % 4 == INIT_KILLED_SESSION) expected[REASON_KILL_SESSION]++;
    else if (index % 6 == INIT_KILLED_ACCOUNT) expected[REASON_KILL_ACCOUNT]++;
    else expected[REASON_NONE]++;
  end
  init_orders("kill registers", expected);
  if (gate_cancels_seen != 0)
    tb_error($sformatf("kill registers: %0d gate cancels", gate_cancels_seen));

  drain();
  final_checks();
endtask
