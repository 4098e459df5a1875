// CYCLES
task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

// Returns just after the edge that begins cycle `at`, so that nonblocking drives made then hold
// during that cycle.
task automatic wait_until_cycle(longint unsigned at);
  @(posedge clk);
  while (cycle + 1 < at) @(posedge clk);
endtask

function automatic int unsigned phase_now();
  return phase_of(cycle + 1);
endfunction

// Returns just after the edge that begins the next cycle of the given phase.
task automatic wait_phase(int unsigned phase);
  @(posedge clk);
  while (phase_of(cycle + 1) != phase) @(posedge clk);
endtask

// RESET
task automatic wait_streams_open();
  do @(posedge clk); while (!streams_open);
endtask

task automatic release_reset();
  @(posedge clk);
  rst_n <= 1'b1;
endtask

// Asserts rst_n between clock edges, like a real asynchronous source.
task automatic assert_reset(int unsigned low_cycles = 4);
  @(negedge clk);
  #(HALF_PERIOD / 3);
  rst_n = 1'b0;
  repeat (low_cycles) @(posedge clk);
endtask

task automatic start_gate();
  wait_cycles(3);
  release_reset();
  wait_streams_open();
endtask

// REGISTERS
task automatic reg_write(logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] data);
  logic [1:0] resp;
  longint unsigned accepted;
  u_axil.write(addr, data, resp, accepted);
endtask

task automatic reg_write_resp(logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                              output logic [1:0] resp);
  longint unsigned accepted;
  u_axil.write(addr, data, resp, accepted);
endtask

// The expected response comes from the test's own reading of the rules, on top of the model's.
task automatic reg_write_expect(logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                                logic [1:0] expected, string what);
  logic [1:0] resp;
  reg_write_resp(addr, data, resp);
  if (resp !== expected)
    tb_error($sformatf("%s: response %0d, expected %0d", what, resp, expected));
endtask

task automatic reg_read(logic [REG_ADDR_WIDTH-1:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  u_axil.read(addr, data, resp);
endtask

task automatic reg_read_check(logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] expected, string what);
  logic [31:0] data;
  reg_read(addr, data);
  if (data !== expected) tb_error($sformatf("%s: read %08h, expected %08h", what, data, expected));
endtask

task automatic set_enable(bit enable);
  reg_write(REG_CONTROL, 32'(enable));
endtask

task automatic set_session(int unsigned session, bit enabled, logic [31:0] rate,
                           logic [15:0] burst);
  logic [REG_ADDR_WIDTH-1:0] base;
  base = REG_SESSION_CONFIG + REG_ADDR_WIDTH'(SESSION_CONFIG_STRIDE * session);
  reg_write(base + SESSION_CONFIG_ENABLE, 32'(enabled));
  reg_write(base + SESSION_CONFIG_RATE, rate);
  reg_write(base + SESSION_CONFIG_BURST, 32'(burst));
endtask

task automatic set_max_age(logic [63:0] age);
  reg_write(REG_REF_MAX_AGE_LO, age[31:0]);
  reg_write(REG_REF_MAX_AGE_HI, age[63:32]);
endtask

// The default limit grows with the open-order sets, so that it allows a walk the same number of
// laps at every table size.
task automatic wait_status_clear(int unsigned status_bit, int unsigned limit = 1_250 * OPEN_SETS);
  logic [31:0] status;
  for (int unsigned tries = 0; tries < limit; tries++) begin
    reg_read(REG_STATUS, status);
    if (!status[status_bit]) return;
    wait_cycles(8);
  end
  tb_error($sformatf("STATUS bit %0d stuck at 1", status_bit));
endtask

// KILL WRITE TIMING
int unsigned kill_write_latency;

// Cycles from the first cycle with awvalid and wvalid to the acceptance of an idle write
task automatic kill_measure_write_latency();
  logic [1:0] resp;
  longint unsigned accepted;
  longint unsigned first;
  @(posedge clk);
  first = cycle + 1;
  u_axil.write(REG_KILL_ACCOUNT_INDEX, 32'd0, resp, accepted);
  kill_write_latency = int'(accepted - first);
  tb_note($sformatf(
          "AXI4-Lite write accepted %0d cycles after its first valid cycle", kill_write_latency));
endtask

// A commit takes effect at the next window boundary; the extra cycles cover the response path.
task automatic commit(output logic [1:0] resp);
  reg_write_resp(REG_COMMIT, 32'd1, resp);
  wait_cycles(PHASES + 2);
endtask

task automatic commit_and_drain();
  logic [1:0] resp;
  commit(resp);
  if (resp !== RESP_OKAY) tb_error("commit refused");
  wait_status_clear(STATUS_DRAINING);
endtask

// TABLE WINDOW
localparam int unsigned ROW_WAY_SHIFT = TABLE_ROW_WAY;

typedef logic [TABLE_DATA_WORDS*32-1:0] image_t;

function automatic int unsigned table_width(table_e id);
  case (id)
    TABLE_INSTRUMENT: return INSTRUMENT_ROW_WIDTH;
    TABLE_ACCOUNT: return ACCOUNT_ROW_WIDTH;
    TABLE_REF_PRICE: return REF_ROW_WIDTH;
    TABLE_OPEN_ORDER: return ORDER_ENTRY_WIDTH;
    TABLE_POSITION: return POSITION_ENTRY_WIDTH;
    default: return ACCOUNT_STATE_WIDTH;
  endcase
endfunction

task automatic table_address(table_e id, int unsigned row, int unsigned way = 0);
  reg_write(REG_TABLE_SELECT, 32'(id));
  reg_write(REG_TABLE_ROW, (32'(way) << ROW_WAY_SHIFT) | 32'(row));
endtask

task automatic table_fill(image_t image, int unsigned width);
  for (int unsigned word = 0; word < (width + 31) / 32; word++)
    reg_write(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * word), image[32*word+:32]);
endtask

task automatic table_command(table_command_e command, output logic [1:0] resp);
  reg_write_resp(REG_TABLE_COMMAND, 32'(command), resp);
endtask

task automatic table_write(table_e id, int unsigned row, image_t image, output logic [1:0] resp,
                           input int unsigned way = 0);
  table_address(id, row, way);
  table_fill(image, table_width(id));
  table_command(COMMAND_WRITE, resp);
endtask

task automatic table_stage(table_e id, int unsigned row, image_t image, output logic [1:0] resp);
  table_address(id, row);
  table_fill(image, table_width(id));
  table_command(COMMAND_STAGE, resp);
endtask

task automatic table_read(table_e id, int unsigned row, output image_t image,
                          output logic [1:0] resp, input int unsigned way = 0);
  logic [31:0] word_data;
  table_address(id, row, way);
  table_command(COMMAND_READ, resp);
  image = '0;
  for (int unsigned word = 0; word < (table_width(id) + 31) / 32; word++) begin
    reg_read(REG_TABLE_DATA + REG_ADDR_WIDTH'(4 * word), word_data);
    image[32*word+:32] = word_data;
  end
endtask

task automatic table_write_ok(table_e id, int unsigned row, image_t image);
  logic [1:0] resp;
  table_write(id, row, image, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("table %0d row %0d write refused", id, row));
endtask

task automatic table_stage_ok(table_e id, int unsigned row, image_t image);
  logic [1:0] resp;
  table_stage(id, row, image, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("table %0d row %0d stage refused", id, row));
endtask

// START OF DAY
// The testbench's own copy of what it configured, used only to shape stimulus.
instrument_row_t instrument_config[int];
account_row_t account_config[int];
logic signed [PRICE_WIDTH-1:0] reference_price[int];
int unsigned day_instruments;
int unsigned day_accounts;
int unsigned day_sessions;

function automatic instrument_row_t default_instrument(int unsigned index);
  instrument_row_t row;
  row = make_instrument(24'(1 + index % 7), 32'(1 + index % 4), 32'(1 + index % 3));
  return row;
endfunction

task automatic load_instrument(int unsigned index, instrument_row_t row);
  instrument_config[index] = row;
  table_write_ok(TABLE_INSTRUMENT, index, image_t'(row));
endtask

task automatic load_account(int unsigned index, account_row_t row);
  account_config[index] = row;
  table_write_ok(TABLE_ACCOUNT, index, image_t'(row));
endtask

task automatic load_reference(int unsigned index, logic signed [PRICE_WIDTH-1:0] price,
                              logic [63:0] stamp);
  reference_price[index] = price;
  table_write_ok(TABLE_REF_PRICE, index, image_t'(make_ref_row(price, stamp)));
endtask

task automatic start_of_day(int unsigned instruments = 8, int unsigned accounts = 8,
                            int unsigned sessions = 4);
  day_instruments = instruments;
  day_accounts = accounts;
  day_sessions = sessions;
  for (int unsigned index = 0; index < instruments; index++)
    load_instrument(index, default_instrument(index));
  for (int unsigned index = 0; index < accounts; index++)
    load_account(index, make_account(3'(index)));
  for (int unsigned index = 0; index < instruments; index++)
    load_reference(index, PRICE_WIDTH'(1200 * (index + 1)), tod_ns);
  for (int unsigned session = 0; session < sessions; session++)
    set_session(session, 1'b1, 32'hffff_ffff, 16'hffff);
  set_max_age(64'h7fff_ffff_ffff_ffff);
  commit_and_drain();
  set_enable(1'b1);
endtask

// STIMULUS
localparam int FRAME_NORMAL = 0;
localparam int FRAME_TRUNCATED = 1;
localparam int FRAME_ONE_BEAT = 2;
localparam int FRAME_NO_LAST = 3;
localparam int ANY_PHASE = -1;

function automatic int send_order(order_beat0_t beat0, order_beat1_t beat1,
                                  int framing = FRAME_NORMAL, int idle_before = 0,
                                  int phase = ANY_PHASE, longint unsigned at_cycle = 0);
  int tag;
  tb_debug($sformatf(
           "order id %0d type %0d side %0d session %0d account %0d instrument %0d price %0d quantity %0d",
           beat0.client_order_id,
           beat0.order_type,
           beat0.side,
           beat0.session,
           beat0.account,
           beat0.instrument,
           longint'($signed(
               beat1.price
           )),
           beat1.quantity
           ));
  case (framing)
    FRAME_TRUNCATED: tag = u_order_source.push(beat0, 1'b0, idle_before, phase, at_cycle, 1'b0, 1);
    FRAME_ONE_BEAT:  tag = u_order_source.push(beat0, 1'b1, idle_before, phase, at_cycle, 1'b0, 1);
    FRAME_NO_LAST: begin
      tag = u_order_source.push(beat0, 1'b0, idle_before, phase, at_cycle);
      void'(u_order_source.push(beat1, 1'b0, 0, ANY_PHASE, 0, 1'b1));
    end
    default: begin
      tag = u_order_source.push(beat0, 1'b0, idle_before, phase, at_cycle);
      void'(u_order_source.push(beat1, 1'b1, 0, ANY_PHASE, 0, 1'b1));
    end
  endcase
  return tag;
endfunction

function automatic int send_new(int unsigned session, int unsigned account, int unsigned instrument,
                                bit sell, logic [63:0] id, logic signed [PRICE_WIDTH-1:0] price,
                                logic [31:0] quantity, int phase = ANY_PHASE,
                                longint unsigned at_cycle = 0);
  return send_order(
      make_order_beat0(
          ORDER_NEW, 8'(sell), 8'(session), 16'(account), 16'(instrument), id
      ),
      make_order_beat1(
          price, quantity
      ),
      FRAME_NORMAL,
      0,
      phase,
      at_cycle
  );
endfunction

function automatic int send_cancel(int unsigned session, int unsigned account,
                                   int unsigned instrument, bit sell, logic [63:0] id,
                                   int phase = ANY_PHASE, longint unsigned at_cycle = 0);
  return send_order(
      make_order_beat0(
          ORDER_CANCEL, 8'(sell), 8'(session), 16'(account), 16'(instrument), id
      ),
      make_order_beat1(
          40'($urandom), $urandom
      ),
      FRAME_NORMAL,
      0,
      phase,
      at_cycle
  );
endfunction

function automatic int send_replace(int unsigned session, int unsigned account,
                                    int unsigned instrument, bit sell, logic [63:0] id,
                                    logic signed [PRICE_WIDTH-1:0] price, logic [31:0] quantity,
                                    int phase = ANY_PHASE, longint unsigned at_cycle = 0);
  return send_order(
      make_order_beat0(
          ORDER_REPLACE, 8'(sell), 8'(session), 16'(account), 16'(instrument), id
      ),
      make_order_beat1(
          price, quantity
      ),
      FRAME_NORMAL,
      0,
      phase,
      at_cycle
  );
endfunction

function automatic int send_report(report_beat_t beat, bit last = 1'b1, int idle_before = 0,
                                   int phase = ANY_PHASE, longint unsigned at_cycle = 0);
  return u_report_source.push(beat, last, idle_before, phase, at_cycle);
endfunction

function automatic int send_fill(
    int unsigned session, int unsigned account, int unsigned instrument, logic [63:0] id,
    logic signed [PRICE_WIDTH-1:0] price, logic [31:0] quantity, bit full = 1'b0,
    logic [7:0] request = ORDER_NEW, int phase = ANY_PHASE, longint unsigned at_cycle = 0);
  return send_report(
      make_report(
          full ? REPORT_FULL_FILL : REPORT_PARTIAL_FILL,
          request,
          8'(session),
          16'(account),
          16'(instrument),
          id,
          price,
          quantity
      ),
      1'b1,
      0,
      phase,
      at_cycle
  );
endfunction

function automatic int send_answer(
    logic [7:0] report_type, logic [7:0] request, int unsigned session, int unsigned account,
    int unsigned instrument, logic [63:0] id, logic signed [PRICE_WIDTH-1:0] price = 0,
    logic [31:0] quantity = 0, int phase = ANY_PHASE, longint unsigned at_cycle = 0);
  return send_report(
      make_report(
          report_type, request, 8'(session), 16'(account), 16'(instrument), id, price, quantity
      ),
      1'b1,
      0,
      phase,
      at_cycle
  );
endfunction

function automatic int send_reference(int unsigned instrument, logic signed [PRICE_WIDTH-1:0] price,
                                      bit clear = 1'b0, longint unsigned at_cycle = 0);
  if (!clear) reference_price[instrument] = price;
  return u_ref_source.push(make_ref(16'(instrument), price, clear), 1'b1, 0, ANY_PHASE, at_cycle);
endfunction

task automatic wait_taken(int tag, output longint unsigned at);
  u_order_source.wait_taken(tag, at);
endtask

task automatic wait_sources_idle();
  while (u_order_source.busy() || u_report_source.busy() || u_ref_source.busy()) @(posedge clk);
endtask

// Aligned, in-collar terms for an instrument configured at start of day.
function automatic logic signed [PRICE_WIDTH-1:0] good_price(int unsigned instrument,
                                                             int signed offset_ticks = 0);
  logic signed [PRICE_WIDTH-1:0] tick;
  logic signed [PRICE_WIDTH-1:0] base;
  tick = PRICE_WIDTH'(instrument_config[instrument].tick_size);
  base = reference_price[instrument] - reference_price[instrument] % tick;
  return base + PRICE_WIDTH'(offset_ticks) * tick;
endfunction

function automatic logic [31:0] good_quantity(int unsigned instrument, int unsigned lots);
  return instrument_config[instrument].lot_size * lots;
endfunction

// RANDOM TRAFFIC
typedef struct {
  int unsigned session;
  int unsigned account;
  int unsigned instrument;
  bit sell;
  logic [63:0] id;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [31:0] quantity;
} order_info_t;

typedef struct {
  int unsigned sessions;  // sessions 0 .. sessions-1 are drawn
  int unsigned accounts;
  int unsigned instruments;
  int unsigned ids;  // client order ids drawn from 1 .. ids
  int unsigned cancel_percent;
  int unsigned replace_percent;
  int unsigned bad_percent;  // orders that break a static check or name unknown keys
  int unsigned frame_error_percent;
  int unsigned max_lots;
  int unsigned fill_percent;
  int unsigned unknown_report_percent;
} traffic_t;

localparam int unsigned RECENT_ORDERS = 64;

traffic_t traffic;
order_info_t recent_orders[$];

function automatic void default_traffic();
  traffic.sessions = day_sessions;
  traffic.accounts = day_accounts;
  traffic.instruments = day_instruments;
  traffic.ids = 40;
  traffic.cancel_percent = 15;
  traffic.replace_percent = 15;
  traffic.bad_percent = 5;
  traffic.frame_error_percent = 0;
  traffic.max_lots = 5;
  traffic.fill_percent = 50;
  traffic.unknown_report_percent = 5;
endfunction

function automatic order_info_t random_new_terms();
  order_info_t info;
  info.session = $urandom_range(traffic.sessions - 1);
  info.account = $urandom_range(traffic.accounts - 1);
  info.instrument = $urandom_range(traffic.instruments - 1);
  info.sell = 1'($urandom);
  info.id = 64'($urandom_range(traffic.ids, 1));
  info.price = good_price(info.instrument, $urandom_range(6) - 3);
  info.quantity = good_quantity(info.instrument, $urandom_range(traffic.max_lots, 1));
  return info;
endfunction

function automatic void remember(order_info_t info);
  recent_orders.push_back(info);
  if (recent_orders.size() > RECENT_ORDERS) void'(recent_orders.pop_front());
endfunction

function automatic order_info_t recent_or_new();
  if (recent_orders.size() == 0) return random_new_terms();
  return recent_orders[$urandom_range(recent_orders.size()-1)];
endfunction

// Bends one field so that a static check or key lookup fails.
function automatic void spoil(ref order_beat0_t beat0, ref order_beat1_t beat1);
  case ($urandom_range(
      7
  ))
    0: beat1.price = beat1.price + 1;
    1: beat1.quantity = beat1.quantity + 1;
    2: beat1.quantity = 0;
    3: beat0.session = 8'($urandom_range(40, traffic.sessions));
    4: beat0.account = 16'($urandom_range(ACCOUNTS + 2, traffic.accounts));
    5: beat0.instrument = 16'($urandom_range(INSTRUMENTS + 2, traffic.instruments));
    6: beat1.price = -beat1.price;
    default: beat0.side = 8'($urandom_range(3, 2));
  endcase
endfunction

function automatic int random_order(int phase = ANY_PHASE, int idle_before = 0);
  order_beat0_t beat0;
  order_beat1_t beat1;
  order_info_t info;
  logic [7:0] order_type;
  int unsigned draw;
  int framing;

  draw = $urandom_range(99);
  if (draw < traffic.cancel_percent) order_type = ORDER_CANCEL;
  else if (draw < traffic.cancel_percent + traffic.replace_percent) order_type = ORDER_REPLACE;
  else order_type = ORDER_NEW;

  if (order_type == ORDER_NEW) begin
    info = random_new_terms();
  end else begin
    info = recent_or_new();
    if (order_type == ORDER_REPLACE) begin
      info.price = good_price(info.instrument, $urandom_range(6) - 3);
      info.quantity = good_quantity(info.instrument, $urandom_range(traffic.max_lots, 1));
    end
  end
  beat0 = make_order_beat0(order_type, 8'(info.sell), 8'(info.session), 16'(info.account),
                           16'(info.instrument), info.id);
  beat1 = make_order_beat1(info.price, info.quantity);
  if ($urandom_range(99) < traffic.bad_percent) spoil(beat0, beat1);
  else if (order_type != ORDER_CANCEL) remember(info);

  framing = FRAME_NORMAL;
  if ($urandom_range(99) < traffic.frame_error_percent)
    framing = $urandom_range(1) ? FRAME_TRUNCATED : FRAME_NO_LAST;
  if (framing == FRAME_NORMAL && $urandom_range(199) == 0) beat0.kind = 8'($urandom);
  return send_order(beat0, beat1, framing, idle_before, phase);
endfunction

// Reports mostly name orders that the model holds open, so that fills and closes keep the
// tables turning over; the model is consulted for stimulus only.
function automatic int random_report(int phase = ANY_PHASE, int idle_before = 0,
                                     longint unsigned at_cycle = 0);
  order_info_t info;
  order_entry_t entry;
  logic [7:0] report_type;
  logic [7:0] request;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [31:0] quantity;
  report_beat_t beat;
  bit open;
  int unsigned draw;

  info = recent_or_new();
  open = 1'b0;
  for (int tries = 0; tries < 4 && !open; tries++) begin
    open = model.get_order(8'(info.session), info.id, entry);
    if (!open) info = recent_or_new();
  end
  if (open) begin
    info.account = entry.account;
    info.instrument = entry.instrument;
  end
  if ($urandom_range(99) < traffic.unknown_report_percent) info.id = info.id + 64'd1000;

  draw = $urandom_range(99);
  request = ORDER_NEW;
  if (open && entry.replace_pending) request = ORDER_REPLACE;
  else if (open && entry.cancel_pending) request = ORDER_CANCEL;
  price = open ? entry.live.price : info.price;
  quantity = open ? entry.live.leaves : info.quantity;
  if (draw < traffic.fill_percent / 2) begin
    report_type = REPORT_FULL_FILL;
  end else if (draw < traffic.fill_percent) begin
    report_type = REPORT_PARTIAL_FILL;
    quantity = good_quantity(info.instrument, 1);
  end else if (draw < traffic.fill_percent + 15) begin
    report_type = request == ORDER_NEW ? REPORT_UNSOLICITED : REPORT_CANCEL_ACK;
  end else if (draw < traffic.fill_percent + 25) begin
    report_type = REPORT_ACK;
    if (request == ORDER_REPLACE) quantity = entry.requested.leaves;
  end else if (draw < traffic.fill_percent + 32) begin
    report_type = REPORT_REJECT;
  end else begin
    report_type = 8'($urandom_range(5));
    request = 8'($urandom_range(2));
  end
  if (report_type == REPORT_PARTIAL_FILL || report_type == REPORT_FULL_FILL)
    price = price + PRICE_WIDTH'($urandom_range(4)) - 2;
  beat = make_report(
      report_type,
      request,
      8'(info.session),
      16'(info.account),
      16'(info.instrument),
      info.id,
      price,
      quantity
  );
  if ($urandom_range(199) == 0) beat.report_type = 8'($urandom_range(9, 6));
  return send_report(beat, 1'b1, idle_before, phase, at_cycle);
endfunction

function automatic int random_reference(int unsigned instruments);
  int unsigned instrument;
  instrument = $urandom_range(instruments - 1);
  return send_reference(
      instrument, reference_price[instrument] + PRICE_WIDTH'($urandom_range(20)) - 10
  );
endfunction

// Keeps each source a few records ahead so that the gate sets the pace.
task automatic run_random_traffic(int unsigned orders, int unsigned report_percent = 80,
                                  int unsigned ref_percent = 20, bit paced = 1'b0);
  for (int unsigned count = 0; count < orders; count++) begin
    while (u_order_source.items.size() > 4) @(posedge clk);
    void'(random_order(paced ? 0 : ANY_PHASE));
    if ($urandom_range(99) < report_percent) void'(random_report(paced ? 1 : ANY_PHASE));
    if ($urandom_range(99) < ref_percent) void'(random_reference(traffic.instruments));
  end
endtask

// DRAIN AND FINAL CHECKS
task automatic drain_settle();
  wait_sources_idle();
  u_egress_sink.always_ready();
  u_audit_sink.always_ready();
  while (model.verdict_q.size() != 0) @(posedge clk);
endtask

task automatic drain(int unsigned quiet_cycles = 300);
  drain_settle();
  wait_cycles(quiet_cycles);
endtask

// Also waits for STATUS.walking to read 0. STATUS is polled during the quiet cycles, so a walk that
// ends within them leaves the timing of the test as drain() has it.
task automatic drain_walk(int unsigned quiet_cycles = 300);
  drain_settle();
  fork
    wait_cycles(quiet_cycles);
    wait_status_clear(STATUS_WALKING);
  join
endtask

task automatic check_counters();
  logic [31:0] data;
  for (int code = 0; code < REASON_COUNTERS; code++) begin
    reg_read(REG_REASON_COUNT + REG_ADDR_WIDTH'(4 * code), data);
    if (data !== model.reason_count(code))
      tb_error($sformatf("REASON_COUNT[%02h] %0d, model %0d", code, data, model.reason_count(code)
               ));
  end
  for (int report_type = 0; report_type < REPORT_TYPES; report_type++) begin
    reg_read(REG_REPORT_COUNT + REG_ADDR_WIDTH'(4 * report_type), data);
    if (data !== model.report_count(report_type))
      tb_error(
          $sformatf(
          "REPORT_COUNT[%0d] %0d, model %0d", report_type, data, model.report_count(report_type)));
  end
  reg_read(REG_UNKNOWN_REPORTS, data);
  if (data !== model.unknown_reports())
    tb_error($sformatf("UNKNOWN_REPORTS %0d, model %0d", data, model.unknown_reports()));
  reg_read(REG_OVERFILLS, data);
  if (data !== model.overfills())
    tb_error($sformatf("OVERFILLS %0d, model %0d", data, model.overfills()));
  reg_read(REG_WALKER_CANCELS, data);
  if (data > model.walker_cancels())
    tb_error($sformatf(
             "WALKER_CANCELS %0d, above the model's %0d marks", data, model.walker_cancels()));
  if (data !== 32'(gate_cancels_seen))
    tb_error($sformatf(
             "WALKER_CANCELS %0d, %0d gate cancels seen on egress", data, gate_cancels_seen));
  reg_read(REG_MALFORMED_REPORTS, data);
  if (data !== model.malformed_reports())
    tb_error($sformatf("MALFORMED_REPORTS %0d, model %0d", data, model.malformed_reports()));
  reg_read(REG_AUDIT_DROPS, data);
  if (data !== 32'(audit_records_missing + gate_cancels_seen - audit_cancels_seen))
    tb_error($sformatf(
             "AUDIT_DROPS %0d, %0d records missing and %0d gate cancel records missing",
             data,
             audit_records_missing,
             gate_cancels_seen - audit_cancels_seen
             ));
endtask

function automatic void reason_summary();
  string text;
  text = "verdicts by reason:";
  for (int code = 0; code < REASON_COUNTERS; code++)
  if (model.reason_count(code) != 0)
    text = {text, $sformatf(" %02h:%0d", code, model.reason_count(code))};
  text = {text, $sformatf(", reports by type:")};
  for (int report_type = 0; report_type < REPORT_TYPES; report_type++)
  text = {text, $sformatf(" %0d", model.report_count(report_type))};
  text = {
    text,
    $sformatf(
        ", unknown %0d, malformed %0d, overfills %0d, walker marks %0d",
        model.unknown_reports(),
        model.malformed_reports(),
        model.overfills(),
        model.walker_cancels()
    )
  };
  tb_note(text);
endfunction

task automatic final_checks();
  int unsigned decided;
  int unsigned waiting;
  if (u_scoreboard.egress_mid) tb_error("egress record left half sent");
  if (u_scoreboard.audit_mid) tb_error("audit record left half sent");
  if (model.egress_q.size() != 0)
    tb_error($sformatf("%0d egress records never sent", model.egress_q.size()));
  if (model.audit_q.size() != 0) begin
    if (u_scoreboard.audit_backpressured) audit_records_missing += model.audit_q.size();
    else tb_error($sformatf("%0d audit records never sent", model.audit_q.size()));
    model.audit_q.delete();
    model.audit_exact_q.delete();
  end
  if (audit_unexplained_gaps > gate_cancels_seen - audit_cancels_seen)
    tb_error($sformatf("%0d gap flags without a drop", audit_unexplained_gaps));
  if (model.gate_cancels_missing() != 0)
    tb_error($sformatf(
             "%0d gate cancels required by the model never sent", model.gate_cancels_missing()));
  if (!u_scoreboard.audit_backpressured && audit_cancels_seen != gate_cancels_seen)
    tb_error($sformatf(
             "%0d gate cancels on egress but %0d gate cancel audit records",
             gate_cancels_seen,
             audit_cancels_seen
             ));
  model.write_decisions(decided, waiting);
  if (decided != 0 || waiting != 0)
    tb_note($sformatf(
            "open-order WRITEs with a cancel in doubt: %0d decided from a visit slot, %0d left open",
            decided,
            waiting
            ));
  check_counters();
  if (model.invariant_errors != 0)
    tb_error($sformatf("reference model reported %0d invariant errors", model.invariant_errors));
  reason_summary();
  tb_note($sformatf(
          "%0d orders, %0d reports, %0d verdicts, %0d egress records, %0d gate cancels, %0d audit records (%0d missing)",
          orders_seen,
          reports_seen,
          verdicts_seen,
          egress_records_seen,
          gate_cancels_seen,
          audit_records_seen,
          audit_records_missing
          ));
endtask

task automatic finish_test();
  if (errors == 0) begin
    $display("TEST %s PASSED at cycle %0d", test_name, cycle);
    $finish;
  end else begin
    error_summary();
    $display("TEST %s FAILED (%0d errors)", test_name, errors);
    $fatal(1, "test failed");
  end
endtask
