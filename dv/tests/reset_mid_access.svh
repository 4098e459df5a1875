localparam int unsigned MIDRESET_WALK_ACCOUNT = 2;
localparam int unsigned MIDRESET_STAGED_FIRST = 16;
localparam int unsigned MIDRESET_STAGED_ROWS = 12;
localparam int unsigned MIDRESET_INSTRUMENTS = 2;
logic [63:0] midreset_next_id = 64'd90000;

// Releases reset and returns at the edge that begins the first cycle out of reset.
task automatic midreset_release();
  longint unsigned rise;
  release_reset();
  rise = cycle + 1;
  wait_until_cycle(rise + 2);
endtask

// Back in operation: registers cleared, a stored kill gone and trading normal.
task automatic midreset_after(string name);
  logic [31:0] status;
  wait_streams_open();
  reg_read(REG_STATUS, status);
  if (status !== 32'(1 << STATUS_INIT_DONE))
    tb_error($sformatf("%s: STATUS %08h after init, expected init done alone", name, status));
  reg_read_check(REG_EPOCH, 32'd0, $sformatf("%s: EPOCH", name));
  reg_read_check(REG_KILL_GLOBAL, 32'd0, $sformatf("%s: KILL_GLOBAL", name));
  reg_read_check(REG_KILL_SESSION, 32'd0, $sformatf("%s: KILL_SESSION", name));
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(MIDRESET_WALK_ACCOUNT));
  reg_read_check(REG_KILL_ACCOUNT, 32'd0, $sformatf("%s: KILL_ACCOUNT", name));
  reg_read_check(REG_WALKER_CANCELS, 32'd0, $sformatf("%s: WALKER_CANCELS", name));
  reg_read_check(REG_CONTROL, 32'd0, $sformatf("%s: CONTROL", name));
  start_of_day(MIDRESET_INSTRUMENTS, MIDRESET_WALK_ACCOUNT + 1, 4);
  for (int unsigned index = 0; index < 4; index++)
    void'(send_new(
        index,
        MIDRESET_WALK_ACCOUNT,
        index % MIDRESET_INSTRUMENTS,
        index[0],
        midreset_next_id++,
        good_price(
            index % MIDRESET_INSTRUMENTS
        ),
        good_quantity(
            index % MIDRESET_INSTRUMENTS, 1)
    ));
  drain(100);
endtask

task automatic midreset_open_orders(int unsigned count);
  for (int unsigned index = 0; index < count; index++)
    void'(send_new(
        index % 4,
        MIDRESET_WALK_ACCOUNT,
        index % MIDRESET_INSTRUMENTS,
        index[0],
        midreset_next_id++,
        good_price(
            index % MIDRESET_INSTRUMENTS
        ),
        good_quantity(
            index % MIDRESET_INSTRUMENTS, 1)
    ));
  wait_sources_idle();
  wait_cycles(40);
endtask

task automatic test_reset_mid_access();
  logic [31:0] status;
  logic [31:0] data;
  logic [1:0] resp;
  longint unsigned accepted;
  image_t image;
  longint unsigned limit;

  start_gate();
  start_of_day(MIDRESET_INSTRUMENTS, MIDRESET_WALK_ACCOUNT + 1, 4);
  default_traffic();

  // RESET IN A WALK WITH EGRESS STALLED
  // Gate cancels wait in the walker queue and the skid buffer, orders are held at ingress and a
  // report arrives in every window when reset falls.
  midreset_open_orders(12);
  u_egress_sink.stall = 1'b1;
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(MIDRESET_WALK_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  // The account's first entry can be in any set, so the wait allows a whole lap.
  limit = cycle + PHASES * OPEN_SETS + 400;
  while (cycle < limit && !(m_egress_tvalid && m_egress_tuser[0])) @(posedge clk);
  if (!(m_egress_tvalid && m_egress_tuser[0])) tb_error("walk: no gate cancel waiting on egress");
  for (int unsigned index = 0; index < 12; index++) begin
    void'(random_order());
    void'(send_answer(REPORT_ACK, ORDER_NEW, 0, 0, 0, 64'd1_000_000 + 64'(index)));
  end
  wait_cycles(10 * PHASES);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("walk: STATUS.walking not set before the reset");
  assert_reset(3);
  u_egress_sink.always_ready();
  midreset_release();
  reg_read(REG_STATUS, status);
  if (status[STATUS_WALKING] || status[STATUS_INIT_DONE])
    tb_error($sformatf("walk: STATUS %08h in the first cycle out of reset", status));
  midreset_after("walk");

  // RESET IN A DRAIN
  // Staged rows of instruments that are never loaded again must not reach the tables after init.
  for (int unsigned index = 0; index < MIDRESET_STAGED_ROWS; index++)
    table_stage_ok(TABLE_INSTRUMENT, MIDRESET_STAGED_FIRST + index,
                   image_t'(default_instrument(MIDRESET_STAGED_FIRST + index)));
  commit(resp);
  if (resp !== RESP_OKAY) tb_error("drain: COMMIT refused");
  reg_read(REG_STATUS, status);
  if (!status[STATUS_DRAINING]) tb_error("drain: STATUS.draining not set before the reset");
  for (int unsigned index = 0; index < 6; index++) void'(random_order());
  wait_cycles(6);
  assert_reset(2);
  midreset_release();
  u_axil.write(REG_TABLE_SELECT, 32'(TABLE_INSTRUMENT), resp, accepted);
  if (resp !== RESP_OKAY)
    tb_error("drain: TABLE_SELECT write in the first cycle out of reset refused");
  tb_debug($sformatf("first write out of reset accepted at %0d", accepted));
  midreset_after("drain");
  for (int unsigned index = 0; index < MIDRESET_STAGED_ROWS; index += 5) begin
    table_read(TABLE_INSTRUMENT, MIDRESET_STAGED_FIRST + index, image, resp);
    if (resp !== RESP_OKAY || image != '0)
      tb_error($sformatf(
               "drain: instrument %0d reads %0d, %h after reset",
               MIDRESET_STAGED_FIRST + index,
               resp,
               image[INSTRUMENT_ROW_WIDTH-1:0]
               ));
  end
  void'(send_new(
      0, 1, MIDRESET_STAGED_FIRST + 4, 1'b0, midreset_next_id++, 40'sd1200, 32'd1
  ));
  drain(100);

  // RESET WHILE A STATE-TABLE COMMAND WAITS FOR A SLOT
  // A report in every window holds the READ back, and reset ends it before its response.
  for (int unsigned index = 0; index < 20; index++)
    void'(send_answer(REPORT_ACK, ORDER_NEW, 1, 1, 1, 64'd2_000_000 + 64'(index), 0, 0, 0));
  wait_cycles(2 * PHASES);
  table_address(TABLE_POSITION, 3);
  fork
    u_axil.write(REG_TABLE_COMMAND, 32'(COMMAND_READ), resp, accepted);
  join_none
  wait_cycles(6 * PHASES + 1);
  if (s_axil_bvalid) tb_error("command: response before the reset, with every slot taken");
  assert_reset(2);
  midreset_release();
  u_axil.write(REG_CONTROL, 32'd0, resp, accepted);
  if (resp !== RESP_OKAY) tb_error("command: CONTROL write in the first cycle refused");
  midreset_after("command");
  table_address(TABLE_POSITION, 3);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_OKAY, "command: READ after reset");

  // RESET WITH A WRITE HALF TAKEN
  // The address of a KILL_GLOBAL write is taken and its data held back. A write after reset must
  // not pair with that address.
  u_axil.aw_delay_fixed = 0;
  u_axil.w_delay_fixed = 40;
  fork
    u_axil.write(REG_KILL_GLOBAL, 32'd1, resp, accepted);
  join_none
  wait_cycles(6);
  assert_reset(2);
  u_axil.aw_delay_fixed = -1;
  u_axil.w_delay_fixed = -1;
  midreset_release();
  reg_write(REG_TABLE_SELECT, 32'd3);
  reg_read_check(REG_TABLE_SELECT, 32'd3, "half write: TABLE_SELECT after reset");
  midreset_after("address half");

  // The data of a KILL_SESSION write is taken and its address held back.
  u_axil.aw_delay_fixed = 40;
  u_axil.w_delay_fixed = 0;
  fork
    u_axil.write(REG_KILL_SESSION, 32'hffff_ffff, resp, accepted);
  join_none
  wait_cycles(6);
  assert_reset(2);
  u_axil.aw_delay_fixed = -1;
  u_axil.w_delay_fixed = -1;
  midreset_release();
  reg_write(REG_TABLE_ROW, 32'd7);
  reg_read_check(REG_TABLE_ROW, 32'd7, "half write: TABLE_ROW after reset");
  midreset_after("data half");

  // RESET WITH RESPONSES HELD
  // A write response and read data held by a master that is not ready vanish with the reset.
  u_axil.response_ready_percent = 0;
  fork
    u_axil.write(REG_KILL_ACCOUNT_INDEX, 32'd4, resp, accepted);
    u_axil.read(REG_ID, data, resp);
  join_none
  wait_cycles(12);
  if (!s_axil_bvalid || !s_axil_rvalid) tb_error("held responses: no response waiting");
  assert_reset(2);
  u_axil.response_ready_percent = 100;
  midreset_release();
  u_axil.read(REG_KILL_ACCOUNT_INDEX, data, resp);
  if (data !== 32'd0 || resp !== RESP_OKAY)
    tb_error($sformatf("held responses: KILL_ACCOUNT_INDEX read %08h after reset", data));
  midreset_after("held responses");

  // NORMAL TRADING
  default_traffic();
  u_egress_sink.ready_percent = 70;
  run_random_traffic(20, 70, 20);
  drain();
  final_checks();
endtask
