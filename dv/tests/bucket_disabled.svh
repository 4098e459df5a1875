localparam int unsigned DISABLED_SESSION = 1;  // one token per 1,024 ns, burst 2
localparam int unsigned DISABLED_ACCOUNT = 1;  // one token per 1,024 ns, burst 4
localparam int unsigned DISABLED_OPEN_SESSION = 0;
localparam int unsigned DISABLED_OPEN_ACCOUNT = 0;
localparam logic [31:0] DISABLED_RATE = 32'h0040_0000;
localparam logic [47:0] DISABLED_HALF_TOKEN = 48'h0000_8000_0000;

logic [63:0] disabled_next_id = 64'd120000;
longint unsigned disabled_write_lead;  // cycles from a write's first valid to its handshake

// TIMED STIMULUS

// The tod holds `value` from cycle `at` on.
task automatic disabled_tod_from(longint unsigned at, logic [63:0] value);
  fork
    begin
      wait_until_cycle(at - 1);
      u_tod.set(value);
    end
  join_none
endtask

// An order of the traded instrument whose first beat is presented in cycle `at`, or as soon as
// the source is free when `at` is 0.
function automatic int disabled_order(int unsigned session, int unsigned account,
                                      longint unsigned at = 0, logic [7:0] order_type = ORDER_NEW,
                                      bit misaligned = 1'b0);
  order_beat0_t beat0;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [63:0] id;
  disabled_next_id++;
  id = order_type == ORDER_NEW ? disabled_next_id : ~disabled_next_id;  // a cancel names no order
  price = good_price(0) + (misaligned ? 1 : 0);
  beat0 = make_order_beat0(order_type, SIDE_BUY, 8'(session), 16'(account), 16'd0, id);
  return send_order(
      beat0, make_order_beat1(price, good_quantity(0, 1)), FRAME_NORMAL, 0, ANY_PHASE, at
  );
endfunction

// Fails the test when an order placed for cycle `at` arrived elsewhere, because the case it
// stands for was then not run.
task automatic disabled_expect_arrival(string name, int tag, longint unsigned at);
  longint unsigned taken;
  wait_taken(tag, taken);
  if (taken != at) tb_error($sformatf("%s: order arrived at %0d, placed for %0d", name, taken, at));
endtask

// One order at the given tod, after the sources have gone idle.
task automatic disabled_step(logic [63:0] tod, int unsigned session, int unsigned account,
                             logic [7:0] order_type = ORDER_NEW, bit misaligned = 1'b0);
  u_tod.set(tod);
  wait_cycles(2);
  void'(disabled_order(session, account, 0, order_type, misaligned));
  wait_sources_idle();
  wait_cycles(2);
endtask

task automatic disabled_calibrate();
  logic [1:0] resp;
  longint unsigned accepted;
  longint unsigned start;
  wait_cycles(2);
  start = cycle + 2;
  wait_until_cycle(start);
  u_axil.write(REG_TABLE_SELECT, 32'(TABLE_ACCOUNT_STATE), resp, accepted);
  disabled_write_lead = accepted - start;
endtask

// Register write whose aw and w handshake falls in cycle `handshake`.
task automatic disabled_write_at(string name, logic [REG_ADDR_WIDTH-1:0] addr, logic [31:0] data,
                                 longint unsigned handshake, output logic [1:0] resp);
  longint unsigned accepted;
  wait_until_cycle(handshake - disabled_write_lead);
  u_axil.write(addr, data, resp, accepted);
  if (accepted != handshake)
    tb_error($sformatf("%s: write accepted at %0d, placed for %0d", name, accepted, handshake));
endtask

// First cycle of the given phase at least `ahead` cycles from now.
function automatic longint unsigned disabled_cycle_at_phase(int unsigned phase,
                                                            int unsigned ahead = 40);
  longint unsigned at = cycle + longint'(ahead);
  while (phase_of(at) != phase) at++;
  return at;
endfunction

function automatic image_t disabled_state_image(account_state_t state);
  return image_t'(state);
endfunction

task automatic disabled_read_state(string name, output account_state_t state);
  image_t image;
  logic [1:0] resp;
  table_read(TABLE_ACCOUNT_STATE, DISABLED_ACCOUNT, image, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: account state READ refused", name));
  state = image[ACCOUNT_STATE_WIDTH-1:0];
endtask

// ACCOUNT STATE WRITE BESIDE DISABLED ORDERS
// The WRITE's handshake is placed at phase 1, so with no reports it takes the slot of the window
// that begins three cycles later. Orders of the account arrive at the given offsets from that
// window's first cycle. The WRITE may take either place against an order of its own window or of
// the window before, and an order of the window after follows it. Every order is rejected with
// GATE_DISABLED at a tod that would refill the written bucket, so whichever place the WRITE takes,
// the row must read back exactly as written.
task automatic disabled_write_case(string name, int offsets[$], logic [63:0] written_time,
                                   logic [63:0] order_tod);
  account_state_t state;
  account_state_t read_back;
  logic [1:0] resp;
  longint unsigned handshake;
  longint unsigned slot;
  int tags[$];

  disabled_read_state(name, state);
  state.bucket_level = DISABLED_HALF_TOKEN;
  state.bucket_time  = written_time;
  table_address(TABLE_ACCOUNT_STATE, DISABLED_ACCOUNT);
  table_fill(disabled_state_image(state), ACCOUNT_STATE_WIDTH);
  u_tod.set(order_tod);

  handshake = disabled_cycle_at_phase(1);
  slot = handshake + 3;
  foreach (offsets[index])
    tags.push_back(disabled_order(
                   DISABLED_OPEN_SESSION, DISABLED_ACCOUNT, slot + longint'(offsets[index])));
  disabled_write_at(name, REG_TABLE_COMMAND, 32'(COMMAND_WRITE), handshake, resp);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: WRITE refused", name));
  foreach (offsets[index])
    disabled_expect_arrival(name, tags[index], slot + longint'(offsets[index]));
  wait_sources_idle();
  wait_cycles(40 * PHASES);

  disabled_read_state(name, read_back);
  if (read_back !== state)
    tb_error($sformatf("%s: account state reads %0h, written %0h", name, read_back, state));
endtask

// ENABLE EDGE BETWEEN ADJACENT WINDOWS
// The last disabled order and the first enabled one are one window apart on one session and
// account, with the tod switched between them.
task automatic disabled_edge(string name, int unsigned session, int unsigned account,
                             logic [63:0] disabled_tod, logic [63:0] enabled_tod);
  longint unsigned handshake;
  logic [1:0] resp;
  int disabled_tag;
  int enabled_tag;

  u_tod.set(disabled_tod);
  handshake = disabled_cycle_at_phase(2);
  disabled_tag = disabled_order(session, account, handshake);
  enabled_tag = disabled_order(session, account, handshake + longint'(PHASES));
  disabled_tod_from(handshake + longint'(PHASES), enabled_tod);
  disabled_write_at(name, REG_CONTROL, 32'd1, handshake, resp);
  disabled_expect_arrival(name, disabled_tag, handshake);
  disabled_expect_arrival(name, enabled_tag, handshake + longint'(PHASES));
  wait_sources_idle();
  wait_cycles(2);
endtask

task automatic test_bucket_disabled();
  account_row_t account;
  account_state_t state;
  logic [63:0] base;
  logic [63:0] time_mark;
  longint unsigned handshake;
  longint unsigned disabled_at;
  longint unsigned enabled_at;
  logic [1:0] resp;
  int tag;
  int enabled_tag;

  start_gate();
  start_of_day(4, 4, 4);
  set_enable(1'b0);
  account = account_config[DISABLED_ACCOUNT];
  account.rate = DISABLED_RATE;
  account.burst = 16'd4;
  load_account(DISABLED_ACCOUNT, account);
  set_session(DISABLED_SESSION, 1'b1, DISABLED_RATE, 16'd2);
  commit_and_drain();
  set_enable(1'b1);
  u_tod.frozen = 1'b1;
  disabled_calibrate();
  base = tod_ns + 64'd100_000;
  bucket_refresh_references(base);

  // SESSION BUCKET ACROSS A DISABLED INTERVAL
  // A disabled order ahead in time would have refilled the bucket and moved its time, so the
  // order after the step back would have found two tokens.
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b0);
  disabled_step(base + 4096, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 4096, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT, ORDER_CANCEL);
  set_enable(1'b1);
  disabled_step(base + 1023, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 1024, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);

  // A disabled order behind in time would have moved the bucket time back, so the refill after
  // it would have counted the gap twice.
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  disabled_step(base + 10_000, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 10_000, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b0);
  disabled_step(base + 1000, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b1);
  disabled_step(base + 3048, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 11_024, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);

  // SESSION RATE COMMITTED WHILE DISABLED
  // The first enabled order refills the whole interval at the rate then in force, here none.
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b0);
  disabled_step(base + 4096, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_session(DISABLED_SESSION, 1'b1, 32'd0, 16'd2);
  commit_and_drain();
  set_enable(1'b1);
  disabled_step(base + 8192, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b0);
  set_session(DISABLED_SESSION, 1'b1, DISABLED_RATE, 16'd2);
  commit_and_drain();
  set_enable(1'b1);
  disabled_step(base + 9216, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);

  // ENABLE EDGE, SESSION BUCKET
  // Forward in time, the enabled order must refill from the last enabled order, not from the
  // disabled one beside it. Backward, it must not refill at all.
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b0);
  disabled_edge("session edge forward", DISABLED_SESSION, DISABLED_OPEN_ACCOUNT, base + 2000,
                base + 2004);
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  disabled_step(base + 10_000, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 10_000, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  set_enable(1'b0);
  disabled_edge("session edge backward", DISABLED_SESSION, DISABLED_OPEN_ACCOUNT, base + 1000,
                base + 3048);

  // ENABLE EDGE, ACCOUNT BUCKET
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  for (int unsigned order = 0; order < 4; order++)
    disabled_step(base, DISABLED_OPEN_SESSION, DISABLED_ACCOUNT);
  set_enable(1'b0);
  disabled_edge("account edge forward", DISABLED_OPEN_SESSION, DISABLED_ACCOUNT, base + 2000,
                base + 2004);
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  for (int unsigned order = 0; order < 4; order++)
    disabled_step(base + 10_000, DISABLED_OPEN_SESSION, DISABLED_ACCOUNT);
  set_enable(1'b0);
  disabled_edge("account edge backward", DISABLED_OPEN_SESSION, DISABLED_ACCOUNT, base + 1000,
                base + 3048);

  // OTHER REJECTS STILL REFILL AND WRITE
  // A tick reject or an unknown cancel ahead in time refills the bucket to its burst and moves its
  // time, so the orders after the step back pass.
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 4096, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT, ORDER_NEW, 1'b1);
  disabled_step(base + 1023, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 1023, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 1023, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 8192, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT, ORDER_CANCEL);
  disabled_step(base + 1500, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  disabled_step(base + 1500, DISABLED_SESSION, DISABLED_OPEN_ACCOUNT);
  time_mark = base + 6000;
  disabled_step(time_mark, DISABLED_OPEN_SESSION, DISABLED_ACCOUNT, ORDER_NEW, 1'b1);
  set_enable(1'b0);
  disabled_step(time_mark + 5000, DISABLED_OPEN_SESSION, DISABLED_ACCOUNT);
  wait_cycles(40 * PHASES);
  disabled_read_state("after a tick reject and a disabled order", state);
  if (state.bucket_time !== time_mark)
    tb_error($sformatf(
             "account bucket time %0d after a tick reject at %0d and a disabled order at %0d",
             state.bucket_time,
             time_mark,
             time_mark + 5000
             ));

  // ACCOUNT STATE WRITE BESIDE DISABLED ORDERS
  base = base + 64'd100_000;
  bucket_refresh_references(base);
  set_enable(1'b0);
  disabled_write_case("order in the window before, ahead of the handshake", '{-4}, base,
                      base + 1024);
  disabled_write_case("order in the window before, after the handshake", '{-1}, base + 10,
                      base + 1034);
  disabled_write_case("order at phase 0 of the slot's window", '{0}, base + 20, base + 1044);
  disabled_write_case("order at phase 2 of the slot's window", '{2}, base + 30, base + 1054);
  disabled_write_case("order at phase 3 of the slot's window", '{3}, base + 40, base + 1064);
  disabled_write_case("order in the window after", '{4}, base + 50, base + 1074);
  disabled_write_case("orders in all three windows, phase 0", '{-4, 0, 4}, base + 60, base + 1084);
  disabled_write_case("orders in all three windows, phase 3", '{-1, 3, 7}, base + 70, base + 1094);

  // ENABLE RIGHT AFTER A WRITE
  // The written bucket holds half a token at base + 5000. The row before it and the disabled order
  // after it would each give the first enabled order a token.
  disabled_read_state("enable after the WRITE", state);
  state.bucket_level = DISABLED_HALF_TOKEN;
  state.bucket_time  = base + 5000;
  table_address(TABLE_ACCOUNT_STATE, DISABLED_ACCOUNT);
  table_fill(disabled_state_image(state), ACCOUNT_STATE_WIDTH);
  u_tod.set(base + 6000);
  handshake = disabled_cycle_at_phase(1);
  disabled_at = handshake + 3 + longint'(PHASES);
  tag = disabled_order(DISABLED_OPEN_SESSION, DISABLED_ACCOUNT, disabled_at);
  disabled_write_at("enable after the WRITE", REG_TABLE_COMMAND, 32'(COMMAND_WRITE), handshake,
                    resp);
  if (resp !== RESP_OKAY) tb_error("enable after the WRITE: WRITE refused");
  handshake   = cycle + disabled_write_lead + 2;
  enabled_at  = handshake + 1;
  enabled_tag = disabled_order(DISABLED_OPEN_SESSION, DISABLED_ACCOUNT, enabled_at);
  disabled_tod_from(enabled_at, base + 5010);
  disabled_write_at("enable after the WRITE", REG_CONTROL, 32'd1, handshake, resp);
  disabled_expect_arrival("enable after the WRITE", tag, disabled_at);
  disabled_expect_arrival("enable after the WRITE", enabled_tag, enabled_at);
  wait_sources_idle();
  wait_cycles(2);
  disabled_step(base + 5010, DISABLED_OPEN_SESSION, DISABLED_ACCOUNT);
  disabled_step(base + 5522, DISABLED_OPEN_SESSION, DISABLED_ACCOUNT);
  wait_cycles(40 * PHASES);
  disabled_read_state("enable after the WRITE", state);

  u_tod.frozen = 1'b0;
  drain();
  final_checks();
  if (model.reason_count(int'(REASON_GATE_DISABLED)) < 16)
    tb_error($sformatf(
             "only %0d GATE_DISABLED rejects", model.reason_count(int'(REASON_GATE_DISABLED))));
  if (model.reason_count(
          int'(REASON_SESSION_RATE)
      ) < 4 || model.reason_count(
          int'(REASON_ACCOUNT_RATE)
      ) < 2)
    tb_error("rate rejects not reached");
endtask
