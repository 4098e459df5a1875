// COVERAGE CASE SELECTION
string COVERAGE_TESTS[$] = '{
    "register_readback",
    "reference_ignored",
    "reference_forward",
    "bucket_one_short",
    "state_write_traffic",
    "commit_staged_traffic"
};

function automatic bit coverage_test_known(string name);
  foreach (COVERAGE_TESTS[index]) if (COVERAGE_TESTS[index] == name) return 1'b1;
  return 1'b0;
endfunction

function automatic bit coverage_test_selected();
  string requested;
  if (!$value$plusargs("TEST=%s", requested)) return 1'b0;
  return coverage_test_known(requested);
endfunction

task automatic run_coverage_test();
  string requested;
  void'($value$plusargs("TEST=%s", requested));
  case (requested)
    "register_readback": test_register_readback();
    "reference_ignored": test_reference_ignored();
    "reference_forward": test_reference_forward();
    "bucket_one_short": test_bucket_one_short();
    "state_write_traffic": test_state_write_traffic();
    "commit_staged_traffic": test_commit_staged_traffic();
    default: ;
  endcase
endtask

logic [63:0] coverage_next_id = 64'd40000;

// REGISTER READ-BACK
task automatic readback_session(int unsigned session, bit enabled, logic [31:0] rate,
                                logic [15:0] burst);
  logic [REG_ADDR_WIDTH-1:0] base;
  base = REG_SESSION_CONFIG + REG_ADDR_WIDTH'(SESSION_CONFIG_STRIDE * session);
  set_session(session, enabled, rate, burst);
  reg_read_check(base + REG_ADDR_WIDTH'(SESSION_CONFIG_ENABLE), 32'(enabled), $sformatf(
                 "session %0d enabled", session));
  reg_read_check(base + REG_ADDR_WIDTH'(SESSION_CONFIG_RATE), rate, $sformatf(
                 "session %0d rate", session));
  reg_read_check(base + REG_ADDR_WIDTH'(SESSION_CONFIG_BURST), 32'(burst), $sformatf(
                 "session %0d burst", session));
  reg_read_check(base + REG_ADDR_WIDTH'(SESSION_CONFIG_BURST + 4), 32'd0, $sformatf(
                 "unmapped word of session %0d", session));
endtask

task automatic test_register_readback();
  logic [31:0] row_values[$] = '{32'h0000_0000, 32'h0000_0012, 32'h0100_0abc, 32'h0300_0007};
  logic [31:0] session_masks[$] = '{32'ha5a5_5a5a, 32'h8000_0001, 32'h0000_0000};

  start_gate();
  start_of_day(4, 4, 4);

  // CONTROL
  set_enable(1'b0);
  reg_read_check(REG_CONTROL, 32'd0, "CONTROL after clearing enable");
  set_enable(1'b1);
  reg_read_check(REG_CONTROL, 32'd1, "CONTROL after setting enable");

  // KILL REGISTERS
  reg_write(REG_KILL_GLOBAL, 32'd1);
  reg_read_check(REG_KILL_GLOBAL, 32'd1, "KILL_GLOBAL set");
  reg_write(REG_KILL_GLOBAL, 32'd0);
  reg_read_check(REG_KILL_GLOBAL, 32'd0, "KILL_GLOBAL cleared");
  foreach (session_masks[index]) begin
    reg_write(REG_KILL_SESSION, session_masks[index]);
    reg_read_check(REG_KILL_SESSION, session_masks[index], "KILL_SESSION");
  end
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd3);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  reg_read_check(REG_KILL_ACCOUNT, 32'd1, "KILL_ACCOUNT of account 3 set");
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd2);
  reg_read_check(REG_KILL_ACCOUNT, 32'd0, "KILL_ACCOUNT of account 2");
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd3);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  reg_read_check(REG_KILL_ACCOUNT, 32'd0, "KILL_ACCOUNT of account 3 cleared");
  wait_status_clear(STATUS_WALKING);

  // TABLE WINDOW ADDRESS
  for (int unsigned id = 0; id <= TABLE_ACCOUNT_STATE; id++) begin
    reg_write(REG_TABLE_SELECT, 32'(id));
    reg_read_check(REG_TABLE_SELECT, 32'(id), "TABLE_SELECT");
  end
  foreach (row_values[index]) begin
    reg_write(REG_TABLE_ROW, row_values[index]);
    reg_read_check(REG_TABLE_ROW, row_values[index], "TABLE_ROW");
  end

  // SESSION CONFIGURATION SHADOWS
  readback_session(5, 1'b1, 32'h1234_5678, 16'hbeef);
  readback_session(5, 1'b0, 32'hffff_ffff, 16'h0001);
  readback_session(31, 1'b1, 32'h0000_0001, 16'hffff);
  readback_session(5, 1'b1, 32'hffff_ffff, 16'hffff);
  readback_session(31, 1'b1, 32'hffff_ffff, 16'hffff);
  commit_and_drain();

  // Orders afterwards show that nothing above was left set.
  for (int unsigned count = 0; count < 8; count++)
    void'(send_new(
        count % 4,
        3,
        count % 4,
        count[0],
        coverage_next_id++,
        good_price(
            count % 4
        ),
        good_quantity(
            count % 4, 1)
    ));
  drain();
  final_checks();
endtask

// REFERENCE BEATS THE GATE MUST IGNORE
task automatic test_reference_ignored();
  ref_beat_t beat;

  start_gate();
  start_of_day(4, 4, 4);

  // Beats with a wrong kind or an instrument out of range, each followed by an order that would
  // fail its collar if the beat had been applied.
  set_enable(1'b0);
  for (int unsigned instrument = 0; instrument < 4; instrument++) begin
    instrument_row_t row;
    row = instrument_config[instrument];
    row.collar_buy = 32'sd4;
    row.collar_sell = 32'sd4;
    load_instrument(instrument, row);
  end
  set_enable(1'b1);
  for (int unsigned instrument = 0; instrument < 4; instrument++) begin
    beat = make_ref(16'(instrument), reference_price[instrument] * 3, 1'b0);
    beat.kind = KIND_ORDER;
    void'(u_ref_source.push(beat, 1'b1));
    beat = make_ref(16'(INSTRUMENTS + instrument), reference_price[instrument] * 3, 1'b0);
    void'(u_ref_source.push(beat, 1'b1));
    beat = make_ref(16'hffff, reference_price[instrument] * 3, 1'b1);
    void'(u_ref_source.push(beat, 1'b1));
    u_ref_source.wait_idle();
    void'(send_new(
        0,
        0,
        instrument,
        1'b0,
        coverage_next_id++,
        good_price(
            instrument
        ),
        good_quantity(
            instrument, 1)
    ));
    void'(send_new(
        0,
        0,
        instrument,
        1'b1,
        coverage_next_id++,
        good_price(
            instrument
        ),
        good_quantity(
            instrument, 1)
    ));
    wait_sources_idle();
  end

  drain();
  final_checks();
  if (model.reason_count(REASON_COLLAR) != 0) tb_error("an ignored reference beat was applied");
endtask

// REFERENCE UPDATE JUST BEFORE AN ORDER
// The buy price is inside a narrow collar around the reference and far above it around the moved
// one, so each verdict shows which of the two the order read.
task automatic test_reference_forward();
  localparam int unsigned INSTRUMENT = 1;
  instrument_row_t row;
  logic signed [PRICE_WIDTH-1:0] reference;
  logic signed [PRICE_WIDTH-1:0] moved_reference;
  logic signed [PRICE_WIDTH-1:0] price;
  longint unsigned start;

  start_gate();
  start_of_day(4, 4, 4);
  set_enable(1'b0);
  row = instrument_config[INSTRUMENT];
  row.collar_buy = 32'sd3;
  row.collar_sell = 32'sd3;
  load_instrument(INSTRUMENT, row);
  set_enable(1'b1);
  reference = reference_price[INSTRUMENT];
  moved_reference = reference / 2;
  price = good_price(INSTRUMENT);

  for (int unsigned pass = 0; pass < 2; pass++) begin
    for (int offset = -2; offset <= 12; offset++) begin
      void'(send_reference(INSTRUMENT, reference));
      wait_sources_idle();
      wait_cycles(2 * PHASES);
      start = cycle + 3 * PHASES + longint'(pass);
      void'(send_reference(INSTRUMENT, moved_reference, 1'b0, start));
      void'(send_new(
          0,
          1,
          INSTRUMENT,
          1'b0,
          coverage_next_id++,
          price,
          good_quantity(
              INSTRUMENT, 1
          ),
          ANY_PHASE,
          longint'(start) + longint'(offset)
      ));
      wait_sources_idle();
    end
  end

  drain();
  final_checks();
  if (model.reason_count(REASON_COLLAR) == 0) tb_error("no order read the moved reference");
endtask

// TOKEN BUCKETS ONE FRACTION UNIT SHORT
// A rate of 2^32 - 1 refills an empty bucket to one unit below a token in 1 ns.
task automatic test_bucket_one_short();
  account_row_t account;
  logic [63:0] start;

  start_gate();
  start_of_day(4, 4, 4);
  set_enable(1'b0);
  account = account_config[2];
  account.rate = 32'hffff_ffff;
  account.burst = 16'd1;
  load_account(2, account);
  set_session(2, 1'b1, 32'hffff_ffff, 16'd1);
  commit_and_drain();
  set_enable(1'b1);
  u_tod.frozen = 1'b1;

  // SESSION BUCKET
  start = tod_ns + 64'd100_000;
  bucket_refresh_references(start);
  bucket_order(start, 2, 0);
  bucket_order(start, 2, 0);
  bucket_order(start + 1, 2, 0);
  bucket_order(start + 2, 2, 0);
  bucket_order(start + 2, 2, 0);

  // ACCOUNT BUCKET
  start = start + 64'd100_000;
  bucket_refresh_references(start);
  bucket_order(start, 0, 2);
  bucket_order(start, 0, 2);
  bucket_order(start + 1, 0, 2);
  bucket_order(start + 2, 0, 2);
  bucket_order(start + 2, 0, 2);

  u_tod.frozen = 1'b0;
  drain();
  final_checks();
  if (model.reason_count(REASON_SESSION_RATE) < 2 || model.reason_count(REASON_ACCOUNT_RATE) < 2)
    tb_error("rate rejects not reached");
endtask

// STATE ROWS WRITTEN BACK WHILE ORDERS FLOW
// Every row in use is rewritten with its own image while the gate is disabled and orders arrive
// in every window, so the writes meet orders on the same sets without changing any state. The
// orders arrive at phase 3, where the access that takes the window's report slot is ahead of them.
typedef struct {
  table_e id;
  int unsigned row;
  int unsigned way;
  image_t image;
} state_row_t;

task automatic test_state_write_traffic();
  state_row_t rows[$];
  state_row_t entry;
  image_t image;
  logic [1:0] resp;
  bit orders_on;

  start_gate();
  start_of_day(6, 6, 4);
  default_traffic();
  traffic.bad_percent = 0;
  traffic.accounts = 3;
  traffic.instruments = 3;
  run_random_traffic(300, 40, 0);
  wait_sources_idle();
  set_enable(1'b0);
  drain(100);

  // ROWS IN USE
  for (int unsigned set = 0; set < OPEN_SETS; set++)
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_read(TABLE_OPEN_ORDER, set, image, resp, way);
      if (resp === RESP_OKAY && image[0]) rows.push_back('{TABLE_OPEN_ORDER, set, way, image});
    end
  for (int unsigned set = 0; set < POSITION_SETS; set++)
    for (int unsigned way = 0; way < WAYS; way++) begin
      table_read(TABLE_POSITION, set, image, resp, way);
      if (resp === RESP_OKAY && image[0]) rows.push_back('{TABLE_POSITION, set, way, image});
    end
  if (rows.size() < 8) tb_error($sformatf("only %0d state rows in use", rows.size()));

  // WRITES AMONG ORDERS
  orders_on = 1'b1;
  fork
    while (orders_on) begin
      while (u_order_source.items.size() > 2) @(posedge clk);
      void'(random_order(3));
    end
    begin
      for (int unsigned round = 0; round < 2; round++) begin
        foreach (rows[index]) begin
          entry = rows[index];
          table_address(entry.id, entry.row, entry.way);
          table_fill(entry.image, table_width(entry.id));
          table_command(COMMAND_WRITE, resp);
          if (resp !== RESP_OKAY)
            tb_error($sformatf(
                     "WRITE of table %0d row %0d way %0d refused", entry.id, entry.row, entry.way));
        end
      end
      orders_on = 1'b0;
    end
  join
  wait_sources_idle();
  drain(100);

  // ROWS UNCHANGED
  foreach (rows[index]) begin
    entry = rows[index];
    table_read(entry.id, entry.row, image, resp, entry.way);
    if (image !== entry.image)
      tb_error($sformatf(
               "table %0d row %0d way %0d reads %0h after writing %0h",
               entry.id,
               entry.row,
               entry.way,
               image,
               entry.image
               ));
  end

  set_enable(1'b1);
  run_random_traffic(100, 40, 0);
  drain();
  final_checks();
endtask

// COMMIT OF STAGED ROWS UNDER TRAFFIC
// Orders arrive at phase 3 of every window, so one verdict falls in the cycle of the commit, and
// the traded instruments and accounts are staged last so that they drain late.
task automatic test_commit_staged_traffic();
  instrument_row_t row;
  logic [1:0] resp;
  bit traffic_on;

  start_gate();
  start_of_day(8, 8, 4);
  default_traffic();
  traffic.bad_percent = 0;
  run_random_traffic(100, 60, 0);
  wait_sources_idle();

  for (int unsigned index = STAGING_ROWS - 1; index >= day_instruments; index--) begin
    row = default_instrument(index);
    table_stage_ok(TABLE_INSTRUMENT, index, image_t'(row));
    instrument_config[index] = row;
  end
  for (int unsigned index = 0; index < day_instruments; index++) begin
    row = instrument_config[index];
    row.multiplier = row.multiplier + 24'd1;
    table_stage_ok(TABLE_INSTRUMENT, index, image_t'(row));
    instrument_config[index] = row;
  end

  traffic_on = 1'b1;
  fork
    while (traffic_on) begin
      while (u_order_source.items.size() > 1 || u_report_source.items.size() > 1) @(posedge clk);
      void'(random_order(3));
      void'(random_report(1));
    end
    begin
      wait_cycles(20 * PHASES);
      reg_write_resp(REG_COMMIT, 32'd1, resp);
      if (resp !== RESP_OKAY) tb_error("COMMIT under traffic refused");
      wait_status_clear(STATUS_DRAINING);
      wait_cycles(8 * PHASES);
      traffic_on = 1'b0;
    end
  join

  drain();
  final_checks();
endtask
