localparam int unsigned MIX_INSTRUMENTS = 8;
localparam int unsigned MIX_ACCOUNTS = 6;
localparam int unsigned MIX_SESSIONS = 4;

bit mix_paused;  // the traffic loop holds its sources empty
bit mix_traffic_done;
int unsigned mix_events[string];

function automatic void mix_count(string name);
  if (!mix_events.exists(name)) mix_events[name] = 0;
  mix_events[name]++;
endfunction

// DAY SHAPE
// Short-sell restricted instruments and position and credit limits in reach of the traffic, so
// that the loop rejects orders for every limit.
task automatic mix_shape_day();
  instrument_row_t row;
  account_row_t account;
  for (int unsigned index = 0; index < MIX_INSTRUMENTS; index++) begin
    row = instrument_config[index];
    if (index % 3 == 2) row.short_sell_restricted = 8'b0010_1010;
    if (index == 6) row.restricted = 8'b0000_0100;
    instrument_config[index] = row;
    table_stage_ok(TABLE_INSTRUMENT, index, image_t'(row));
  end
  for (int unsigned index = 0; index < MIX_ACCOUNTS; index++) begin
    account = account_config[index];
    account.long_limit = 48'(40 + 10 * index);
    account.short_limit = 48'(30 + 10 * index);
    account.credit_limit = 96'(4_000_000 + 500_000 * index);
    account_config[index] = account;
    table_stage_ok(TABLE_ACCOUNT, index, image_t'(account));
  end
  commit_and_drain();
endtask

// TRAFFIC
// A report beat without tlast is malformed and must change nothing.
function automatic void mix_malformed_report();
  report_beat_t beat;
  order_info_t  info;
  info = recent_or_new();
  beat = make_report(
      8'($urandom_range(
          5
      )),
      8'($urandom_range(
          2
      )),
      8'(info.session),
      16'(info.account),
      16'(info.instrument),
      info.id,
      info.price,
      info.quantity
  );
  void'(send_report(beat, 1'b0));
endfunction

task automatic mix_traffic(int unsigned orders);
  int unsigned draw;
  for (int unsigned count = 0; count < orders; count++) begin
    while (mix_paused) @(posedge clk);
    while (u_order_source.items.size() > 3) @(posedge clk);
    void'(random_order());
    draw = $urandom_range(99);
    if (draw < 70) void'(random_report());
    else if (draw < 72) mix_malformed_report();
    draw = $urandom_range(199);
    if (draw < 40) void'(random_reference(MIX_INSTRUMENTS));
    else if (draw == 40) void'(send_reference($urandom_range(MIX_INSTRUMENTS - 1), 0, 1'b1));
  end
  mix_traffic_done = 1'b1;
endtask

// CONTROL EVENTS
task automatic mix_hold_traffic();
  mix_paused = 1'b1;
  wait_sources_idle();
  wait_cycles(10 * PHASES);
endtask

// Staged rows change limits, restrictions and the multiplier while fills keep arriving, so fills
// around the boundary price with the row in force at their configuration read.
task automatic mix_commit_rows();
  instrument_row_t row;
  account_row_t account;
  int unsigned index;
  repeat ($urandom_range(
      3, 1
  )) begin
    index = $urandom_range(MIX_ACCOUNTS - 1);
    account = account_config[index];
    account.long_limit = 48'($urandom_range(80, 10));
    account.short_limit = 48'($urandom_range(80, 10));
    account.credit_limit = 96'($urandom_range(8_000_000, 1_000_000));
    account.max_quantity = $urandom_range(3) == 0 ? 32'($urandom_range(20, 4)) : 32'hffff_ffff;
    account_config[index] = account;
    table_stage_ok(TABLE_ACCOUNT, index, image_t'(account));
  end
  repeat ($urandom_range(
      2, 1
  )) begin
    index = $urandom_range(MIX_INSTRUMENTS - 1);
    row = instrument_config[index];
    row.short_sell_restricted = 8'($urandom);
    row.restricted = $urandom_range(3) == 0 ? 8'(1 << $urandom_range(7)) : 8'h00;
    row.multiplier = 24'($urandom_range(7, 1));
    instrument_config[index] = row;
    table_stage_ok(TABLE_INSTRUMENT, index, image_t'(row));
  end
  commit_and_drain();
  mix_count("commit");
endtask

// A kill is cleared after a random delay, often while its walk still runs.
task automatic mix_kill_and_clear();
  int unsigned scope;
  int unsigned index;
  scope = $urandom_range(2);
  index = 0;
  case (scope)
    0: reg_write(REG_KILL_GLOBAL, 32'd1);
    1: begin
      index = $urandom_range(MIX_SESSIONS - 1);
      reg_write(REG_KILL_SESSION, 32'd1 << index);
    end
    default: begin
      index = $urandom_range(MIX_ACCOUNTS - 1);
      reg_write(REG_KILL_ACCOUNT_INDEX, 32'(index));
      reg_write(REG_KILL_ACCOUNT, 32'd1);
    end
  endcase
  wait_cycles($urandom_range(160, 8));
  case (scope)
    0: reg_write(REG_KILL_GLOBAL, 32'd0);
    1: reg_write(REG_KILL_SESSION, 32'd0);
    default: begin
      reg_write(REG_KILL_ACCOUNT_INDEX, 32'(index));
      reg_write(REG_KILL_ACCOUNT, 32'd0);
    end
  endcase
  mix_count("kill and clear");
endtask

// A second kill of another scope lands in the middle of the first one's walk.
task automatic mix_kill_during_walk();
  int unsigned session;
  int unsigned account;
  session = $urandom_range(MIX_SESSIONS - 1);
  account = $urandom_range(MIX_ACCOUNTS - 1);
  reg_write(REG_KILL_SESSION, 32'd1 << session);
  wait_cycles($urandom_range(40, 4));
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(account));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles($urandom_range(200, 20));
  reg_write(REG_KILL_SESSION, 32'd0);
  wait_cycles($urandom_range(40, 4));
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(account));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  mix_count("kill during walk");
endtask

// The pin is raised and lowered between edges and held long enough for its synchronizer.
task automatic mix_kill_pin();
  @(negedge clk);
  kill_pin = 1'b1;
  wait_cycles($urandom_range(12, 3));
  @(negedge clk);
  kill_pin = 1'b0;
  wait_cycles($urandom_range(120, 8));
  reg_write(REG_KILL_GLOBAL, 32'd0);
  mix_count("kill pin");
endtask

task automatic mix_session_config();
  set_session($urandom_range(MIX_SESSIONS - 1), 1'b1, 32'($urandom_range(
              32'h4000_0000, 32'h0100_0000)), 16'($urandom_range(8, 2)));
  commit_and_drain();
  mix_count("session config");
endtask

task automatic mix_state_read();
  case ($urandom_range(
      2
  ))
    0: state_read_check(TABLE_OPEN_ORDER, $urandom_range(OPEN_SETS - 1), $urandom_range(WAYS - 1));
    1:
    state_read_check(TABLE_POSITION, $urandom_range(POSITION_SETS - 1), $urandom_range(WAYS - 1));
    default: state_read_check(TABLE_ACCOUNT_STATE, $urandom_range(MIX_ACCOUNTS - 1), 0);
  endcase
  mix_count("state read");
endtask

// Orders of the disabled gate leave their buckets alone, and the write then clears the
// executed notional and tops up the bucket of one account. The sources are held empty around
// the write, because its place among the events of its own and the previous window is free.
task automatic mix_state_write();
  image_t image;
  logic [1:0] resp;
  account_state_t state;
  logic [NOTIONAL_WIDTH-1:0] open_notional;
  logic [NOTIONAL_WIDTH-1:0] executed_notional;
  int unsigned account;

  set_enable(1'b0);
  wait_cycles($urandom_range(20 * PHASES, 4 * PHASES));
  mix_hold_traffic();
  account = $urandom_range(MIX_ACCOUNTS - 1);
  model.get_account(16'(account), open_notional, executed_notional);
  state = '0;
  state.open_notional = open_notional;
  state.executed_notional = '0;
  state.bucket_level = 48'h0008_0000_0000;
  state.bucket_time = tod_ns;
  table_write(TABLE_ACCOUNT_STATE, account, image_t'(state), resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("account state %0d write refused", account));
  table_read(TABLE_ACCOUNT_STATE, account, image, resp);
  if (image[ACCOUNT_STATE_WIDTH-1:0] != state)
    tb_error($sformatf(
             "account state %0d reads %0h after its write", account, image[ACCOUNT_STATE_WIDTH-1:0]
             ));
  mix_paused = 1'b0;
  wait_cycles($urandom_range(8 * PHASES, 2 * PHASES));
  set_enable(1'b1);
  mix_count("state write");
endtask

task automatic mix_control();
  while (!mix_traffic_done) begin
    wait_cycles($urandom_range(300, 60));
    if (mix_traffic_done) break;
    case ($urandom_range(
        10
    ))
      0, 1: mix_commit_rows();
      2, 3: mix_kill_and_clear();
      4: mix_kill_during_walk();
      5: mix_kill_pin();
      6: mix_session_config();
      7, 8: mix_state_write();
      default: repeat ($urandom_range(4, 1)) mix_state_read();
    endcase
  end
endtask

task automatic test_random_mix();
  int unsigned orders;
  string summary;

  if (!$value$plusargs("ORDERS=%d", orders)) orders = 4000;
  start_gate();
  start_of_day(MIX_INSTRUMENTS, MIX_ACCOUNTS, MIX_SESSIONS);
  mix_shape_day();
  default_traffic();
  traffic.ids = 24;
  traffic.frame_error_percent = 2;
  traffic.max_lots = 8;
  model.start_history();
  mix_paused = 1'b0;
  mix_traffic_done = 1'b0;
  mix_events.delete();

  // BACKPRESSURE AND IDLE GAPS
  u_order_source.idle_percent = 15;
  u_report_source.idle_percent = 15;
  u_ref_source.idle_percent = 30;
  u_egress_sink.ready_percent = 75;
  u_egress_sink.burst_stall_percent = 1;
  u_egress_sink.burst_stall_max = 24;
  u_audit_sink.ready_percent = 90;
  u_audit_sink.burst_stall_percent = 1;
  u_audit_sink.burst_stall_max = 40;
  u_axil.response_ready_percent = 70;
  u_axil.max_skew = 3;

  fork
    mix_traffic(orders);
    mix_control();
  join

  u_axil.response_ready_percent = 100;
  drain(800);
  set_enable(1'b0);
  wait_cycles(8);
  random_full_read_state();
  final_checks();
  summary = "control events:";
  foreach (mix_events[name]) summary = {summary, $sformatf(" %s %0d,", name, mix_events[name])};
  tb_note(summary);
endtask
