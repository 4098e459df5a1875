bit map_traffic_stop;

// Mapped words that a write can change
function automatic bit map_writable(logic [REG_ADDR_WIDTH-1:0] word);
  int unsigned offset;
  if (word inside {REG_CONTROL, REG_COMMIT, REG_KILL_GLOBAL, REG_KILL_SESSION,
                   REG_KILL_ACCOUNT_INDEX, REG_KILL_ACCOUNT, REG_REF_MAX_AGE_LO,
                   REG_REF_MAX_AGE_HI, REG_TABLE_SELECT, REG_TABLE_ROW, REG_TABLE_COMMAND})
    return 1'b1;
  if (word >= REG_TABLE_DATA && word < REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * TABLE_DATA_WORDS))
    return 1'b1;
  if (word >= REG_SESSION_CONFIG &&
      word < REG_SESSION_CONFIG + REG_ADDR_WIDTH'(SESSIONS * SESSION_CONFIG_STRIDE)) begin
    offset = int'(32'(word) - 32'(REG_SESSION_CONFIG)) % SESSION_CONFIG_STRIDE;
    return offset <= SESSION_CONFIG_BURST;
  end
  return 1'b0;
endfunction

// Address bits 1:0 are ignored, so each access sets them from its own index.
function automatic logic [REG_ADDR_WIDTH-1:0] map_address(logic [REG_ADDR_WIDTH-1:0] word,
                                                          int unsigned index);
  return word | REG_ADDR_WIDTH'(index % 4);
endfunction

task automatic map_traffic_background();
  while (!map_traffic_stop) begin
    void'(random_order());
    if ($urandom_range(99) < 80) void'(random_report());
    if ($urandom_range(99) < 20) void'(random_reference(traffic.instruments));
    while (!map_traffic_stop && u_order_source.items.size() > 4) @(posedge clk);
  end
endtask

// A counter read during traffic may lag the model, but it never goes back and never passes the
// number of orders taken so far.
task automatic map_counter_check(logic [REG_ADDR_WIDTH-1:0] addr, inout logic [31:0] last);
  logic [31:0] data;
  reg_read(addr, data);
  if (data < last)
    tb_error($sformatf("counter %03h went back from %0d to %0d", addr, last, data));
  if (64'(data) > orders_seen + reports_seen)
    tb_error($sformatf(
             "counter %03h read %0d with only %0d orders and %0d reports taken",
             addr,
             data,
             orders_seen,
             reports_seen
             ));
  last = data;
endtask

// One write and one read started in the same cycle, each waiting for its own response
task automatic map_write_beside_read(logic [REG_ADDR_WIDTH-1:0] write_addr, logic [31:0] data,
                                     logic [REG_ADDR_WIDTH-1:0] read_addr);
  logic [31:0] read_data;
  fork
    reg_write_expect(write_addr, data, RESP_OKAY, $sformatf("write %03h beside a read", write_addr));
    reg_read(read_addr, read_data);
  join
  tb_debug($sformatf("read %03h beside a write: %08h", read_addr, read_data));
endtask

task automatic test_register_map_traffic();
  logic [REG_ADDR_WIDTH-1:0] word;
  logic [REG_ADDR_WIDTH-1:0] address;
  logic [31:0] counters[int unsigned];
  logic [31:0] data;
  logic [1:0] resp;
  int unsigned ignored_writes;
  int unsigned seed;
  int unsigned past_indices[5] = '{ACCOUNTS, ACCOUNTS + 3, ACCOUNTS + 7, 'hffff, 2 * ACCOUNTS + 1};

  start_gate();
  start_of_day(8, 8, 4);
  default_traffic();
  traffic.bad_percent = 10;
  reg_write(REG_TABLE_SELECT, 32'(TABLE_POSITION));
  reg_write(REG_TABLE_ROW, 32'd5);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd7);
  set_session(9, 1'b1, 32'h0000_1234, 16'h0042);

  u_egress_sink.ready_percent = 60;
  u_audit_sink.ready_percent = 70;
  u_axil.max_skew = 3;
  for (int unsigned code = 0; code < 8; code++) counters[code] = 0;
  map_traffic_stop = 1'b0;
  fork
    map_traffic_background();
  join_none
  wait_cycles(40);

  // IGNORED WRITES
  // All ones into read-only and unmapped words, at a rotating byte offset. An alias of CONTROL,
  // a kill register, COMMIT or a table register would show in the verdicts or the read-back
  // below. Seed 1 takes the even words and seed 2 the odd ones, so the two runs cover the map.
  if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
  ignored_writes = 0;
  for (int unsigned index = 0; index < (1 << (REG_ADDR_WIDTH - 2)); index++) begin
    word = REG_ADDR_WIDTH'(4 * index);
    if (map_writable(word) || index % 2 == seed % 2) continue;
    address = map_address(word, index);
    reg_write_expect(address, 32'hffff_ffff, RESP_OKAY, $sformatf("write to %03h", address));
    ignored_writes++;
    if (index % 64 == 0) map_counter_check(REG_REASON_COUNT, counters[0]);
  end
  tb_note($sformatf("%0d read-only and unmapped words written", ignored_writes));

  // READ-BACK
  // The model gives every stable register. Counters move with traffic and are bounded above.
  for (int unsigned index = 0; index < 32; index++) begin
    word = REG_ADDR_WIDTH'(4 * index);
    reg_read(map_address(word, index), data);
  end
  for (int unsigned index = 0; index < 48; index++) begin
    word = REG_SESSION_CONFIG + REG_ADDR_WIDTH'(4 * index);
    reg_read(map_address(word, index), data);
  end
  for (int unsigned index = 0; index < 24; index++) begin
    word = REG_ADDR_WIDTH'($urandom_range((1 << (REG_ADDR_WIDTH - 2)) - 1) * 4);
    if (word >= REG_REASON_COUNT && word <= REG_MALFORMED_REPORTS) continue;
    reg_read(map_address(word, index), data);
  end
  reg_read(12'h518, data);
  reg_read(12'h51c, data);
  for (int unsigned code = 0; code < 8; code++) begin
    map_counter_check(REG_REASON_COUNT + REG_ADDR_WIDTH'(4 * code), counters[code]);
  end
  reg_read_check(REG_CONTROL, 32'd1, "CONTROL after the ignored writes");
  reg_read_check(REG_KILL_GLOBAL, 32'd0, "KILL_GLOBAL after the ignored writes");
  reg_read_check(REG_KILL_SESSION, 32'd0, "KILL_SESSION after the ignored writes");
  reg_read_check(REG_EPOCH, 32'd1, "EPOCH after the ignored writes");
  reg_read_check(REG_TABLE_SELECT, 32'(TABLE_POSITION), "TABLE_SELECT after the ignored writes");
  reg_read_check(REG_TABLE_ROW, 32'd5, "TABLE_ROW after the ignored writes");

  // FIELD WIDTHS
  // Only the stated bits are stored, and bit 0 alone acts in CONTROL, KILL_GLOBAL and COMMIT.
  reg_write(map_address(REG_CONTROL, 3), 32'hffff_ffff);
  reg_read_check(map_address(REG_CONTROL, 1), 32'd1, "CONTROL written with all ones");
  reg_write(REG_KILL_GLOBAL, 32'hffff_fffe);
  reg_write(REG_COMMIT, 32'hffff_fffe);
  reg_read_check(REG_KILL_GLOBAL, 32'd0, "KILL_GLOBAL written with bit 0 clear");
  reg_read_check(REG_EPOCH, 32'd1, "EPOCH after a COMMIT write with bit 0 clear");
  reg_write(REG_TABLE_SELECT, 32'hffff_fff8 | 32'(TABLE_ACCOUNT_STATE));
  reg_read_check(REG_TABLE_SELECT, 32'(TABLE_ACCOUNT_STATE), "TABLE_SELECT high bits");
  reg_write(REG_TABLE_ROW, 32'hffff_ffff);
  reg_read_check(REG_TABLE_ROW, 32'h03ff_ffff, "TABLE_ROW high bits");
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'hffff_0005);
  reg_read_check(REG_KILL_ACCOUNT_INDEX, 32'd5, "KILL_ACCOUNT_INDEX high bits");
  reg_write(REG_SESSION_CONFIG + REG_ADDR_WIDTH'(9 * SESSION_CONFIG_STRIDE + SESSION_CONFIG_BURST),
            32'hffff_1234);
  reg_write(REG_SESSION_CONFIG + REG_ADDR_WIDTH'(9 * SESSION_CONFIG_STRIDE + SESSION_CONFIG_ENABLE),
            32'hffff_fffe);
  reg_read_check(REG_SESSION_CONFIG + REG_ADDR_WIDTH'(9 * SESSION_CONFIG_STRIDE +
                                                      SESSION_CONFIG_BURST), 32'h0000_1234,
                 "session 9 burst high bits");
  reg_read_check(REG_SESSION_CONFIG + REG_ADDR_WIDTH'(9 * SESSION_CONFIG_STRIDE +
                                                      SESSION_CONFIG_ENABLE), 32'd0,
                 "session 9 enable written with bit 0 clear");

  // A READ of account state through a select and row with high bits set
  reg_write(REG_TABLE_SELECT, 32'hffff_fff8 | 32'(TABLE_ACCOUNT_STATE));
  reg_write(REG_TABLE_ROW, 32'hfc00_0002);
  reg_write_expect(REG_TABLE_COMMAND, 32'(COMMAND_READ), RESP_OKAY,
                   "account state READ after high select and row bits");
  for (int unsigned index = 0; index < (ACCOUNT_STATE_WIDTH + 31) / 32; index++)
    reg_read(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * index), data);

  // WRITES AND READS IN ONE CYCLE
  // The order of a read and a write of one register that meet is not stated, so the model leaves
  // such a read unchecked. The responses are held at random here.
  u_axil.response_ready_percent = 50;
  for (int unsigned index = 0; index < 16; index++) begin
    map_write_beside_read(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * (index % TABLE_DATA_WORDS)),
                          $urandom, REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * (index % TABLE_DATA_WORDS)));
    map_write_beside_read(REG_KILL_ACCOUNT_INDEX, 32'(index % 4), REG_KILL_ACCOUNT);
    map_write_beside_read(REG_REF_MAX_AGE_HI, 32'h7fff_ffff, REG_REF_MAX_AGE_HI);
    map_write_beside_read(REG_CONTROL, 32'd1, REG_CONTROL);
  end

  u_axil.response_ready_percent = 100;

  // ACCOUNT INDEX AT AND PAST THE ACCOUNT COUNT
  // Each write of KILL_ACCOUNT is ignored, so accounts whose index shares the low bits keep
  // trading in the traffic above.
  foreach (past_indices[index]) begin
    int unsigned selected;
    selected = past_indices[index];
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'(selected));
    reg_read_check(REG_KILL_ACCOUNT_INDEX, 32'(selected), "KILL_ACCOUNT_INDEX past the count");
    reg_write_expect(REG_KILL_ACCOUNT, 32'd1, RESP_OKAY, "KILL_ACCOUNT past the count");
    wait_cycles(PHASES);
    reg_read_check(REG_KILL_ACCOUNT, 32'd0, "KILL_ACCOUNT past the count");
    wait_cycles(8 * PHASES);
  end
  for (int unsigned account = 0; account < 8; account++) begin
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'(account));
    reg_read_check(REG_KILL_ACCOUNT, 32'd0, $sformatf("KILL_ACCOUNT of account %0d", account));
  end
  reg_read(REG_STATUS, data);
  tb_debug($sformatf("STATUS %08h after the ignored account kills", data));

  // An index with bits above 15 set selects the account in bits 15:0.
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'h0001_0003);
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(24 * PHASES);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'd3);
  reg_read_check(REG_KILL_ACCOUNT, 32'd1, "KILL_ACCOUNT of account 3 set through a high index");
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'hffff_0003);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  wait_cycles(24 * PHASES);

  // TABLE_COMMAND holds the command in bits 3:0
  reg_write(REG_TABLE_SELECT, 32'(TABLE_POSITION));
  reg_write(REG_TABLE_ROW, 32'd1);
  reg_write_resp(REG_TABLE_COMMAND, 32'h0000_0010 | 32'(COMMAND_READ), resp);
  if (resp !== RESP_OKAY) tb_error("READ with bit 4 of TABLE_COMMAND set refused");
  reg_read_check(REG_TABLE_STATUS, 32'd0, "TABLE_STATUS after a READ with high command bits");

  map_traffic_stop = 1'b1;
  u_axil.max_skew = 0;
  drain();
  wait_status_clear(STATUS_WALKING);
  for (int unsigned code = 0; code < 8; code++)
    map_counter_check(REG_REASON_COUNT + REG_ADDR_WIDTH'(4 * code), counters[code]);
  final_checks();
endtask
