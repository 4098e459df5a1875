logic [63:0] commit_next_id = 64'd13000;

task automatic commit_expect_refused(string what);
  logic [31:0] status;
  reg_read(REG_TABLE_STATUS, status);
  if (!status[TABLE_STATUS_ERROR]) tb_error($sformatf("%s: TABLE_STATUS.error not set", what));
endtask

// Streams orders of quantity 15 on account 1, one per window, and commits in the middle. Each
// verdict is also checked against the boundary rule directly: the new limit applies exactly
// when the order's configuration read is at or after the first phase-0 cycle at or after the
// COMMIT's acceptance plus two.
task automatic commit_between_orders(int unsigned phase, logic [31:0] new_max);
  account_row_t account;
  logic [1:0] resp;
  logic [31:0] old_max;
  longint unsigned accepted;
  longint unsigned boundary;
  longint unsigned config_read;
  longint unsigned t0;
  int tags[$];
  int unsigned first_sequence;
  bit new_seen;
  bit old_seen;

  account = account_config[1];
  old_max = account.max_quantity;
  account.max_quantity = new_max;
  table_stage_ok(TABLE_ACCOUNT, 1, image_t'(account));
  account_config[1] = account;
  first_sequence = int'(orders_seen);
  for (int unsigned count = 0; count < 8; count++)
    tags.push_back(send_new(0, 1, 0, 1'b0, commit_next_id++, good_price(0), 32'd15, 0));
  wait_cycles(4 * PHASES);
  wait_phase(phase);
  u_axil.write(REG_COMMIT, 32'd1, resp, accepted);
  if (resp !== RESP_OKAY) tb_error("commit between orders refused");
  wait_sources_idle();
  wait_status_clear(STATUS_DRAINING);
  while (model.verdict_q.size() != 0) @(posedge clk);

  boundary = accepted + 2;
  while (phase_of(boundary) != 0) boundary++;
  new_seen = 1'b0;
  old_seen = 1'b0;
  foreach (tags[index]) begin
    bit expect_accept;
    int unsigned sequence_number;
    t0 = u_order_source.taken_cycle[tags[index]];
    config_read = t0 + 1;
    while (phase_of(config_read) != 0) config_read++;
    expect_accept = (config_read >= boundary ? new_max : old_max) >= 32'd15;
    if (config_read >= boundary) new_seen = 1'b1;
    else old_seen = 1'b1;
    sequence_number = first_sequence + index;
    if (!u_scoreboard.verdict_log.exists(sequence_number))
      tb_error($sformatf("no verdict for order %0d", sequence_number));
    else if (u_scoreboard.verdict_log[sequence_number][REASON_WIDTH] != expect_accept)
      tb_error($sformatf(
               "order at %0d (configuration read %0d) against a COMMIT at %0d (phase %0d, boundary %0d): accept %0b, expected %0b",
               t0,
               config_read,
               accepted,
               phase_of(
                   accepted
               ),
               boundary,
               u_scoreboard.verdict_log[sequence_number][REASON_WIDTH],
               expect_accept
               ));
  end
  if (!new_seen || !old_seen) tb_error("commit did not fall between the orders");
endtask

task automatic test_commit();
  logic [1:0] resp;
  logic [31:0] status;
  image_t image;
  instrument_row_t row;
  account_row_t account;

  // EVERY TABLE COMMAND AND COMMIT REFUSED DURING INIT
  wait_cycles(3);
  release_reset();
  wait_cycles(4);
  table_address(TABLE_INSTRUMENT, 1);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_SLVERR, "READ during init");
  commit_expect_refused("READ during init");
  reg_write(REG_TABLE_DATA, 32'h1);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_WRITE), RESP_SLVERR, "WRITE during init");
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_STAGE), RESP_SLVERR, "STAGE during init");
  table_address(TABLE_POSITION, 0);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_SLVERR, "state READ during init");
  reg_write_expect(REG_COMMIT, 32'd1, RESP_SLVERR, "COMMIT during init");
  commit_expect_refused("COMMIT during init");
  reg_read(REG_STATUS, status);
  if (status[STATUS_INIT_DONE]) tb_error("init done too early for this case");
  wait_streams_open();
  reg_read_check(REG_EPOCH, 32'd0, "EPOCH after refused commit");

  start_of_day(8, 8, 4);

  // DIRECT WRITE REFUSED WHILE ENABLED
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_WRITE), RESP_SLVERR, "WRITE while enabled");
  table_address(TABLE_INSTRUMENT, 0);
  table_fill(image_t'(instrument_config[0]), INSTRUMENT_ROW_WIDTH);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_WRITE), RESP_SLVERR, "WRITE while enabled");
  commit_expect_refused("WRITE while enabled");

  // OUT OF RANGE SELECTIONS
  set_enable(1'b0);
  table_address(TABLE_INSTRUMENT, INSTRUMENTS);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_SLVERR, "row out of range");
  table_address(TABLE_POSITION, POSITION_SETS - 1, 0);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_OKAY, "last position set");
  table_address(TABLE_POSITION, POSITION_SETS);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_SLVERR, "set out of range");
  reg_write(REG_TABLE_SELECT, 32'd6);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_SLVERR, "table id 6");
  set_enable(1'b1);

  // EPOCH COMMIT BETWEEN CONSECUTIVE ORDERS
  for (int unsigned phase = 0; phase < PHASES; phase++)
    commit_between_orders(phase, phase % 2 == 0 ? 32'd20 : 32'd10);
  reg_read_check(REG_EPOCH, 32'd5, "EPOCH after five commits");

  // SHADOW SESSION CONFIGURATION
  set_session(2, 1'b0, 32'hffff_ffff, 16'hffff);
  for (int unsigned count = 0; count < 8; count++)
    void'(send_new(2, 0, 0, 1'b0, commit_next_id++, good_price(0), good_quantity(0, 1), 0));
  wait_cycles(3 * PHASES);
  reg_write(REG_COMMIT, 32'd1);
  wait_sources_idle();
  set_session(2, 1'b1, 32'hffff_ffff, 16'hffff);
  commit_and_drain();

  // STAGING: 64 ROWS, THE 65TH REFUSED, A RESTAGE ACCEPTED
  for (int unsigned index = 0; index < STAGING_ROWS; index++) begin
    row = default_instrument(index);
    row.multiplier = 24'(100 + index);
    table_stage_ok(TABLE_INSTRUMENT, index, image_t'(row));
    if (index < day_instruments) instrument_config[index] = row;
  end
  table_stage(TABLE_INSTRUMENT, STAGING_ROWS, image_t'(default_instrument(0)), resp);
  if (resp !== RESP_SLVERR) tb_error("65th staged row accepted");
  commit_expect_refused("65th staged row");
  row = default_instrument(1);
  row.multiplier = 24'd3001;
  table_stage_ok(TABLE_INSTRUMENT, 1, image_t'(row));
  instrument_config[1] = row;
  reg_write_expect(REG_COMMIT, 32'd1, RESP_OKAY, "COMMIT of a full bank");

  // WHILE THE ACTIVE BANK DRAINS
  wait_cycles(PHASES);
  reg_write_expect(REG_COMMIT, 32'd1, RESP_SLVERR, "COMMIT while draining");
  set_enable(1'b0);
  table_address(TABLE_ACCOUNT, 0);
  table_fill(image_t'(account_config[0]), ACCOUNT_ROW_WIDTH);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_WRITE), RESP_SLVERR, "WRITE while draining");
  row = default_instrument(0);
  row.multiplier = 24'd4000;
  table_stage_ok(TABLE_INSTRUMENT, 0, image_t'(row));
  table_read(TABLE_INSTRUMENT, 0, image, resp);
  row = image[INSTRUMENT_ROW_WIDTH-1:0];
  if (row.multiplier != 24'd4000) tb_error("READ does not return the open bank's row");
  table_read(TABLE_INSTRUMENT, 1, image, resp);
  row = image[INSTRUMENT_ROW_WIDTH-1:0];
  if (row.multiplier != 24'd3001) tb_error("READ does not return the active bank's row");
  table_read(TABLE_INSTRUMENT, 100, image, resp);
  row = image[INSTRUMENT_ROW_WIDTH-1:0];
  if (row.valid) tb_error("READ of a row in neither bank does not return the table");
  reg_read(REG_STATUS, status);
  if (!status[STATUS_DRAINING]) tb_error("drain ended before the read-back case was done");
  set_enable(1'b1);
  wait_status_clear(STATUS_DRAINING);
  table_read(TABLE_INSTRUMENT, 1, image, resp);
  row = image[INSTRUMENT_ROW_WIDTH-1:0];
  if (row.multiplier != 24'd3001) tb_error("READ after the drain does not return the table");
  commit_and_drain();
  instrument_config[0].multiplier = 24'd4000;

  // STAGING OF A REFERENCE PRICE ROW
  table_stage(TABLE_REF_PRICE, 0, image_t'(make_ref_row(reference_price[0], tod_ns)), resp);
  if (resp !== RESP_SLVERR) tb_error("STAGE of a reference price row accepted");

  // TRAFFIC ACROSS COMMITS
  default_traffic();
  traffic.instruments = 8;
  fork
    run_random_traffic(300, 60, 20);
    begin
      for (int unsigned count = 0; count < 6; count++) begin
        wait_cycles(100);
        account = account_config[count%4];
        account.max_quantity = 32'(4 + count);
        table_stage_ok(TABLE_ACCOUNT, count % 4, image_t'(account));
        commit_and_drain();
      end
    end
  join

  drain();
  final_checks();
  if (model.reason_count(REASON_MAX_QUANTITY) == 0) tb_error("commit cases saw no old limit");
endtask
