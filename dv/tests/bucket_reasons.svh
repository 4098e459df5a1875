localparam int unsigned REASONS_SWEEP_SESSION = 1;  // 1/64 token per ns, burst 2
localparam int unsigned REASONS_SWEEP_ACCOUNT = 1;
localparam int unsigned REASONS_EMPTY_SESSION = 2;  // burst 0, never passes
localparam int unsigned REASONS_EMPTY_ACCOUNT = 2;
localparam int unsigned REASONS_SLOW_SESSION = 3;  // one fraction unit per ns, burst 2
localparam int unsigned REASONS_SLOW_ACCOUNT = 3;
localparam int unsigned REASONS_FAST_SESSION = 4;  // half a token per ns, burst 1
localparam int unsigned REASONS_FAST_ACCOUNT = 4;
localparam int unsigned REASONS_OPEN = 0;  // session 0 and account 0 are left wide open
localparam int unsigned REASONS_MISSING_INSTRUMENT = 3;  // reference cleared through the feed
localparam int unsigned REASONS_STALE_INSTRUMENT = 2;
localparam logic [31:0] REASONS_SWEEP_RATE = 32'h0400_0000;
localparam logic [47:0] REASONS_LONG_LIMIT = 48'd1_000_000;
localparam logic [63:0] REASONS_STEP_BACK = 64'd1000;
localparam logic [63:0] REASONS_CASE_SPACING = 64'd100_000;
localparam logic [63:0] REASONS_FAR = 64'd1_000_000;
localparam logic [63:0] REASONS_MAX_AGE = 64'd5000;

// One rejected order per case, named by the check that rejects it.
typedef enum int {
  SWEEP_TRUNCATED,
  SWEEP_ONE_BEAT,
  SWEEP_NO_LAST,
  SWEEP_KIND,
  SWEEP_TYPE,
  SWEEP_SIDE,
  SWEEP_DISABLED,
  SWEEP_SESSION_ALIAS,
  SWEEP_SESSION_OFF,
  SWEEP_ACCOUNT_RANGE,
  SWEEP_INSTRUMENT_RANGE,
  SWEEP_KILL_GLOBAL,
  SWEEP_KILL_SESSION,
  SWEEP_KILL_ACCOUNT,
  SWEEP_ZERO_QUANTITY,
  SWEEP_TICK,
  SWEEP_LOT,
  SWEEP_REF_MISSING,
  SWEEP_DUPLICATE,
  SWEEP_UNKNOWN_ORDER,
  SWEEP_CANCEL_PENDING,
  SWEEP_LONG_LIMIT,
  SWEEP_OTHER_RATE
} sweep_case_e;

typedef struct {
  int unsigned sequence_number;
  bit accept;
  logic [7:0] reason;
  string what;
} reasons_expect_t;

reasons_expect_t reasons_expected[$];
logic [63:0] reasons_next_id = 64'd150000;

// ORDER HELPERS
function automatic logic [63:0] reasons_id();
  reasons_next_id++;
  return reasons_next_id;
endfunction

// Sends one order with the tod held at `tod` in its arrival cycle and returns its sequence number.
task automatic reasons_send(order_beat0_t beat0, order_beat1_t beat1, int framing,
                            logic [63:0] tod, output int unsigned sequence_number);
  u_tod.set(tod);
  wait_cycles(1);
  void'(send_order(beat0, beat1, framing));
  wait_sources_idle();
  wait_cycles(2);
  sequence_number = int'(orders_seen) - 1;
endtask

task automatic reasons_expect(int unsigned sequence_number, bit accept, logic [7:0] reason,
                              string what);
  reasons_expect_t expected;
  expected.sequence_number = sequence_number;
  expected.accept = accept;
  expected.reason = accept ? REASON_NONE : reason;
  expected.what = what;
  reasons_expected.push_back(expected);
endtask

task automatic reasons_good(int unsigned session, int unsigned account, logic [63:0] tod,
                            bit accept, logic [7:0] reason, string what, output logic [63:0] id);
  int unsigned sequence_number;
  id = reasons_id();
  reasons_send(make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(session), 16'(account), 16'd0, id),
               make_order_beat1(good_price(0), good_quantity(0, 1)), FRAME_NORMAL, tod,
               sequence_number);
  reasons_expect(sequence_number, accept, reason, what);
endtask

// Full fills close what the case opened, so that the open-order sets never fill up.
function automatic void reasons_close(int unsigned session, int unsigned account,
                                      logic [63:0] ids[$], logic [31:0] quantity = 1);
  foreach (ids[index])
  void'(send_fill(session, account, 0, ids[index], good_price(0), quantity, 1'b1));
endfunction

// The rejected order of one case. `uses` is whether the spec has it refill and write back the
// bucket under test.
task automatic reasons_rejected_order(sweep_case_e kind, bit session_bucket, logic [63:0] open_id,
                                      output order_beat0_t beat0, output order_beat1_t beat1,
                                      output int framing, output logic [7:0] reason,
                                      output bit uses);
  int unsigned session;
  int unsigned account;
  session = session_bucket ? REASONS_SWEEP_SESSION : REASONS_OPEN;
  account = session_bucket ? REASONS_OPEN : REASONS_SWEEP_ACCOUNT;
  beat0 = make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(session), 16'(account), 16'd0, reasons_id());
  beat1 = make_order_beat1(good_price(0), good_quantity(0, 1));
  framing = FRAME_NORMAL;
  uses = 1'b1;
  case (kind)
    SWEEP_TRUNCATED: begin
      framing = FRAME_TRUNCATED;
      reason = REASON_FRAMING;
      uses = 1'b0;
    end
    SWEEP_ONE_BEAT: begin
      framing = FRAME_ONE_BEAT;
      reason = REASON_FRAMING;
      uses = 1'b0;
    end
    SWEEP_NO_LAST: begin
      framing = FRAME_NO_LAST;
      reason = REASON_FRAMING;
      uses = 1'b0;
    end
    SWEEP_KIND: begin
      beat0.kind = 8'h4E;
      reason = REASON_FRAMING;
      uses = 1'b0;
    end
    SWEEP_TYPE: begin
      beat0.order_type = 8'd3;
      reason = REASON_BAD_FIELD;
      uses = 1'b0;
    end
    SWEEP_SIDE: begin
      beat0.side = 8'd2;
      reason = REASON_BAD_FIELD;
      uses = 1'b0;
    end
    SWEEP_DISABLED: begin
      reason = REASON_GATE_DISABLED;
      uses = 1'b0;
    end
    // The field's low five bits name the session under test, whose bucket a field of 32 or
    // more must leave alone. The account bucket is still used.
    SWEEP_SESSION_ALIAS: begin
      beat0.session = 8'(session + 32);
      reason = REASON_UNKNOWN_SESSION;
      uses = !session_bucket;
    end
    SWEEP_SESSION_OFF: reason = REASON_UNKNOWN_SESSION;
    SWEEP_ACCOUNT_RANGE: begin
      beat0.account = 16'hffff;
      reason = REASON_UNKNOWN_ACCOUNT;
      uses = session_bucket;
    end
    SWEEP_INSTRUMENT_RANGE: begin
      beat0.instrument = 16'hffff;
      reason = REASON_UNKNOWN_INSTRUMENT;
    end
    SWEEP_KILL_GLOBAL: reason = REASON_KILL_GLOBAL;
    SWEEP_KILL_SESSION: reason = REASON_KILL_SESSION;
    SWEEP_KILL_ACCOUNT: reason = REASON_KILL_ACCOUNT;
    SWEEP_ZERO_QUANTITY: begin
      beat1.quantity = '0;
      reason = REASON_BAD_QUANTITY;
    end
    SWEEP_TICK: begin
      beat0.instrument = 16'd1;
      beat1 = make_order_beat1(good_price(1) + 1, good_quantity(1, 1));
      reason = REASON_TICK;
    end
    SWEEP_LOT: begin
      beat0.instrument = 16'd1;
      beat1 = make_order_beat1(good_price(1), good_quantity(1, 1) + 1);
      reason = REASON_LOT;
    end
    SWEEP_REF_MISSING: begin
      beat0.instrument = 16'(REASONS_MISSING_INSTRUMENT);
      beat1 = make_order_beat1(good_price(REASONS_MISSING_INSTRUMENT),
                               good_quantity(REASONS_MISSING_INSTRUMENT, 1));
      reason = REASON_REF_MISSING;
    end
    SWEEP_DUPLICATE: begin
      beat0.client_order_id = open_id;
      reason = REASON_DUPLICATE;
    end
    SWEEP_UNKNOWN_ORDER: begin
      beat0.order_type = ORDER_REPLACE;
      reason = REASON_UNKNOWN_ORDER;
    end
    SWEEP_CANCEL_PENDING: begin
      beat0.order_type = ORDER_CANCEL;
      beat0.client_order_id = open_id;
      reason = REASON_CANCEL_PENDING;
    end
    SWEEP_LONG_LIMIT: begin
      beat1.quantity = 32'(REASONS_LONG_LIMIT) * 2;
      reason = REASON_LONG_LIMIT;
    end
    default: begin
      if (session_bucket) begin
        beat0.account = 16'(REASONS_EMPTY_ACCOUNT);
        reason = REASON_ACCOUNT_RATE;
      end else begin
        beat0.session = 8'(REASONS_EMPTY_SESSION);
        reason = REASON_SESSION_RATE;
      end
    end
  endcase
endtask

// Sets (or clears) whatever a case needs in force around its rejected order.
task automatic reasons_condition(sweep_case_e kind, bit session_bucket, bit active);
  int unsigned session;
  int unsigned account;
  session = session_bucket ? REASONS_SWEEP_SESSION : REASONS_OPEN;
  account = session_bucket ? REASONS_OPEN : REASONS_SWEEP_ACCOUNT;
  case (kind)
    SWEEP_DISABLED: set_enable(!active);
    SWEEP_SESSION_OFF: begin
      set_session(session, !active, REASONS_SWEEP_RATE, 16'd2);
      commit_and_drain();
    end
    SWEEP_KILL_GLOBAL: reg_write(REG_KILL_GLOBAL, 32'(active));
    SWEEP_KILL_SESSION: reg_write(REG_KILL_SESSION, active ? 32'd1 << session : 32'd0);
    SWEEP_KILL_ACCOUNT: begin
      reg_write(REG_KILL_ACCOUNT_INDEX, 32'(account));
      reg_write(REG_KILL_ACCOUNT, 32'(active));
    end
    default: ;
  endcase
endtask

function automatic bit reasons_needs_condition(sweep_case_e kind);
  return kind inside {SWEEP_DISABLED, SWEEP_SESSION_OFF, SWEEP_KILL_GLOBAL, SWEEP_KILL_SESSION,
                      SWEEP_KILL_ACCOUNT};
endfunction

// WRITE-BACK AND TOKEN CASE
// With the bucket at one token at tod T, the rejected order must take none, so the next order at
// T passes. Another rejected order at T - 1000 then either moves the bucket time back (every
// reason but FRAMING, BAD_FIELD and GATE_DISABLED, and a session field of 32 or more for the
// session bucket) or leaves it, which decides whether an order at T + 63 finds a whole token.
task automatic reasons_case(sweep_case_e kind, bit session_bucket, logic [63:0] base);
  int unsigned session;
  int unsigned account;
  int unsigned sequence_number;
  logic [63:0] opened[$];
  logic [63:0] id;
  logic [7:0] rate_reason;
  order_beat0_t beat0;
  order_beat1_t beat1;
  int framing;
  logic [7:0] reason;
  bit uses;
  string name;

  session = session_bucket ? REASONS_SWEEP_SESSION : REASONS_OPEN;
  account = session_bucket ? REASONS_OPEN : REASONS_SWEEP_ACCOUNT;
  rate_reason = session_bucket ? REASON_SESSION_RATE : REASON_ACCOUNT_RATE;
  name = $sformatf("%s, %s bucket", kind.name(), session_bucket ? "session" : "account");

  // two tokens down to one
  reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": first order"}, id);
  opened.push_back(id);

  if (reasons_needs_condition(kind)) begin
    reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": second order"}, id);
    opened.push_back(id);
  end else begin
    reasons_rejected_order(kind, session_bucket, opened[0], beat0, beat1, framing, reason, uses);
    if (kind == SWEEP_CANCEL_PENDING) begin
      // the client's own cancel, accepted, which never takes a token
      reasons_send(beat0, beat1, framing, base, sequence_number);
      reasons_expect(sequence_number, 1'b1, REASON_NONE, {name, ": cancel"});
    end else begin
      reasons_send(beat0, beat1, framing, base, sequence_number);
      reasons_expect(sequence_number, 1'b0, reason, {name, ": rejected at T"});
    end
    reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": order after the reject"},
                 id);
    opened.push_back(id);
  end

  // the bucket is now empty at T
  reasons_condition(kind, session_bucket, 1'b1);
  reasons_rejected_order(kind, session_bucket, opened[0], beat0, beat1, framing, reason, uses);
  // The session bucket is empty here and is checked before the account bucket.
  if (kind == SWEEP_OTHER_RATE) reason = REASON_SESSION_RATE;
  reasons_send(beat0, beat1, framing, base - REASONS_STEP_BACK, sequence_number);
  reasons_expect(sequence_number, 1'b0, reason, {name, ": rejected a step back"});
  reasons_condition(kind, session_bucket, 1'b0);

  reasons_good(session, account, base + 64'd63, uses, rate_reason, {name, ": order at T + 63"},
               id);
  opened.push_back(id);
  reasons_close(session, account, opened);
endtask

// TOD AT THE ARRIVAL CYCLE
// The tod reads `at` in cycle `when` only, and `around` in the cycles on either side.
task automatic reasons_tod_pulse(longint unsigned when, logic [63:0] at, logic [63:0] around);
  fork
    begin
      while (cycle + 2 != when) @(negedge clk);
      u_tod.set(around);
      @(negedge clk);
      u_tod.set(at);
      @(negedge clk);
      u_tod.set(around);
    end
  join_none
endtask

function automatic longint unsigned reasons_next_window(int unsigned ahead = 12);
  longint unsigned when = cycle + longint'(ahead);
  while (phase_of(when) != 0) when++;
  return when;
endfunction

task automatic reasons_placed_order(string name, order_beat0_t beat0, order_beat1_t beat1,
                                    logic [63:0] at, logic [63:0] around, bit accept,
                                    logic [7:0] reason);
  longint unsigned when;
  longint unsigned taken;
  int tag;
  when = reasons_next_window();
  reasons_tod_pulse(when, at, around);
  tag = send_order(beat0, beat1, FRAME_NORMAL, 0, 0, when);
  wait_taken(tag, taken);
  if (taken != when) tb_error($sformatf("%s: order arrived at %0d, placed for %0d", name, taken, when));
  wait_sources_idle();
  wait_cycles(2);
  reasons_expect(int'(orders_seen) - 1, accept, reason, name);
endtask

// A refill must use the tod of the first beat's cycle, not of a cycle next to it.
task automatic reasons_tod_edge(bit session_bucket, logic [63:0] base);
  int unsigned session;
  int unsigned account;
  logic [63:0] opened[$];
  logic [63:0] id;
  logic [7:0] rate_reason;
  string name;
  session = session_bucket ? REASONS_SWEEP_SESSION : REASONS_OPEN;
  account = session_bucket ? REASONS_OPEN : REASONS_SWEEP_ACCOUNT;
  rate_reason = session_bucket ? REASON_SESSION_RATE : REASON_ACCOUNT_RATE;
  name = session_bucket ? "tod edge, session bucket" : "tod edge, account bucket";

  reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": first order"}, id);
  opened.push_back(id);
  reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": second order"}, id);
  opened.push_back(id);
  id = reasons_id();
  reasons_placed_order({name, ": 63/64 of a token at t0"},
                       make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(session), 16'(account), 16'd0, id),
                       make_order_beat1(good_price(0), good_quantity(0, 1)), base + 64'd63,
                       base + REASONS_FAR, 1'b0, rate_reason);
  opened.push_back(id);
  reasons_good(session, account, base + 64'd64, 1'b1, REASON_NONE, {name, ": one token"}, id);
  opened.push_back(id);
  reasons_close(session, account, opened);
endtask

// The reference stamp and the order's age both use the tod of their own arrival cycle.
task automatic reasons_stale_edge(logic [63:0] stamp);
  longint unsigned when;
  longint unsigned taken;
  int tag;
  logic signed [PRICE_WIDTH-1:0] price;
  logic [63:0] id;

  price = reference_price[REASONS_STALE_INSTRUMENT];
  when = reasons_next_window();
  reasons_tod_pulse(when, stamp, stamp - REASONS_FAR);
  tag = send_reference(REASONS_STALE_INSTRUMENT, price, 1'b0, when);
  u_ref_source.wait_taken(tag, taken);
  if (taken != when)
    tb_error($sformatf("stale edge: reference arrived at %0d, placed for %0d", taken, when));
  wait_cycles(PHASES);

  id = reasons_id();
  reasons_placed_order("stale edge: age exactly the maximum",
                       make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(REASONS_OPEN), 16'(REASONS_OPEN),
                                        16'(REASONS_STALE_INSTRUMENT), id),
                       make_order_beat1(good_price(REASONS_STALE_INSTRUMENT),
                                        good_quantity(REASONS_STALE_INSTRUMENT, 1)),
                       stamp + REASONS_MAX_AGE, stamp + REASONS_MAX_AGE + REASONS_FAR, 1'b1,
                       REASON_NONE);
  void'(send_fill(REASONS_OPEN, REASONS_OPEN, REASONS_STALE_INSTRUMENT, id,
                  good_price(REASONS_STALE_INSTRUMENT), good_quantity(REASONS_STALE_INSTRUMENT, 1),
                  1'b1));
  reasons_placed_order("stale edge: age one above the maximum",
                       make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(REASONS_OPEN), 16'(REASONS_OPEN),
                                        16'(REASONS_STALE_INSTRUMENT), reasons_id()),
                       make_order_beat1(good_price(REASONS_STALE_INSTRUMENT),
                                        good_quantity(REASONS_STALE_INSTRUMENT, 1)),
                       stamp + REASONS_MAX_AGE + 64'd1, stamp, 1'b0, REASON_REF_STALE);
endtask

// ADJACENT WINDOWS
// The tod reads values[i] from cycle when[i] on.
task automatic reasons_tod_plan(longint unsigned when[$], logic [63:0] values[$]);
  fork
    begin
      foreach (when[index]) begin
        while (cycle + 1 != when[index]) @(negedge clk);
        u_tod.set(values[index]);
        @(negedge clk);
      end
    end
  join_none
endtask

// Orders of one bucket in consecutive windows, each with its own tod, so that every one of them
// reads a bucket that the order of the window before has just written, or left alone.
typedef struct {
  logic [63:0] offset;  // from base, modulo 2^64
  int kind;  // 0 good, 1 tick, 2 truncated, 3 cancel of step 0, 4 replace of step 1
  bit accept;
} reasons_step_t;

localparam int unsigned REASONS_STEPS = 14;
localparam int unsigned REASONS_STEP_LOTS = 1000;

// Orders of one bucket in consecutive windows, each with its own tod, so that every one of them
// reads a bucket that the order of the window before has just written, or left alone. A partial
// fill of the first order shares each later window, before the order or after it, so that the
// account state row is written by both lanes of the round.
task automatic reasons_back_to_back(bit session_bucket, logic [63:0] base);
  reasons_step_t steps[REASONS_STEPS] = '{
      '{64'd0, 0, 1'b1},
      '{64'd0, 0, 1'b1},
      '{-64'd1000, 1, 1'b0},
      '{64'd63, 0, 1'b1},
      '{64'd63, 0, 1'b1},
      '{64'd63, 0, 1'b0},
      '{64'd127, 0, 1'b1},
      '{-64'd5000, 2, 1'b0},
      '{64'd190, 0, 1'b0},
      '{64'd191, 0, 1'b1},
      '{64'd191, 3, 1'b1},
      '{64'd191, 4, 1'b0},
      '{64'd255, 4, 1'b1},
      '{64'd255, 0, 1'b0}
  };
  int unsigned session;
  int unsigned account;
  logic [7:0] rate_reason;
  longint unsigned first;
  longint unsigned when[$];
  longint unsigned fill_when[int];
  logic [63:0] values[$];
  logic [63:0] ids[$];
  int tags[$];
  int fill_tags[int];
  longint unsigned taken;
  int unsigned first_sequence;
  order_beat0_t beat0;
  order_beat1_t beat1;
  logic [7:0] reason;
  string name;

  session = session_bucket ? REASONS_SWEEP_SESSION : REASONS_OPEN;
  account = session_bucket ? REASONS_OPEN : REASONS_SWEEP_ACCOUNT;
  rate_reason = session_bucket ? REASON_SESSION_RATE : REASON_ACCOUNT_RATE;
  name = session_bucket ? "adjacent windows, session bucket" : "adjacent windows, account bucket";
  first_sequence = int'(orders_seen);
  first = reasons_next_window(16);
  foreach (steps[index]) begin
    when.push_back(first + 4 * longint'(index));
    values.push_back(base + steps[index].offset);
  end
  reasons_tod_plan(when, values);

  foreach (steps[index]) begin
    ids.push_back(reasons_id());
    beat0 = make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(session), 16'(account), 16'd0, ids[index]);
    beat1 = make_order_beat1(good_price(0), good_quantity(0, REASONS_STEP_LOTS));
    reason = steps[index].accept ? REASON_NONE : rate_reason;
    case (steps[index].kind)
      1: begin
        beat0.instrument = 16'd1;
        beat1 = make_order_beat1(good_price(1) + 1, good_quantity(1, 1));
        reason = REASON_TICK;
      end
      2: reason = REASON_FRAMING;
      3: begin
        beat0.order_type = ORDER_CANCEL;
        beat0.client_order_id = ids[0];
      end
      4: begin
        beat0.order_type = ORDER_REPLACE;
        beat0.client_order_id = ids[1];
        beat1 = make_order_beat1(good_price(0, -1), good_quantity(0, REASONS_STEP_LOTS));
      end
      default: ;
    endcase
    tags.push_back(send_order(beat0, beat1, steps[index].kind == 2 ? FRAME_TRUNCATED : FRAME_NORMAL,
                              0, 0, when[index]));
    if (index != 0) begin
      fill_when[index] = when[index] + (index % 2 == 1 ? 0 : 2);
      fill_tags[index] = send_fill(session, account, 0, ids[0], good_price(0), 32'd1, 1'b0,
                                   ORDER_NEW, phase_of(fill_when[index]), fill_when[index]);
    end
    reasons_expect(first_sequence + index, steps[index].accept, reason,
                   $sformatf("%s: step %0d", name, index));
  end
  foreach (tags[index]) begin
    wait_taken(tags[index], taken);
    if (taken != when[index])
      tb_error($sformatf("%s: step %0d arrived at %0d, placed for %0d", name, index, taken,
                         when[index]));
  end
  foreach (fill_tags[index]) begin
    u_report_source.wait_taken(fill_tags[index], taken);
    if (taken != fill_when[index])
      tb_error($sformatf("%s: fill of step %0d arrived at %0d, placed for %0d", name, index,
                         taken, fill_when[index]));
  end
  wait_sources_idle();
  wait_cycles(2);
  reasons_close(session, account, ids, good_quantity(0, REASONS_STEP_LOTS));
endtask

// BURST LOWERED BY A COMMIT
// The level is clipped to the burst in force even when nothing refills it.
task automatic reasons_set_burst(bit session_bucket, logic [15:0] burst);
  account_row_t account;
  if (session_bucket) begin
    set_session(REASONS_SWEEP_SESSION, 1'b1, REASONS_SWEEP_RATE, burst);
  end else begin
    account = make_account(3'd1);
    account.long_limit = REASONS_LONG_LIMIT;
    account.rate = REASONS_SWEEP_RATE;
    account.burst = burst;
    table_stage_ok(TABLE_ACCOUNT, REASONS_SWEEP_ACCOUNT, image_t'(account));
  end
  commit_and_drain();
endtask

task automatic reasons_burst_lowered(bit session_bucket, logic [63:0] base);
  int unsigned session;
  int unsigned account;
  logic [7:0] rate_reason;
  logic [63:0] opened[$];
  logic [63:0] id;
  string name;
  session = session_bucket ? REASONS_SWEEP_SESSION : REASONS_OPEN;
  account = session_bucket ? REASONS_OPEN : REASONS_SWEEP_ACCOUNT;
  rate_reason = session_bucket ? REASON_SESSION_RATE : REASON_ACCOUNT_RATE;
  name = session_bucket ? "burst lowered, session bucket" : "burst lowered, account bucket";

  reasons_set_burst(session_bucket, 16'd4);
  reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": four tokens"}, id);
  opened.push_back(id);
  reasons_set_burst(session_bucket, 16'd1);
  reasons_good(session, account, base, 1'b1, REASON_NONE, {name, ": three clipped to one"}, id);
  opened.push_back(id);
  reasons_good(session, account, base, 1'b0, rate_reason, {name, ": empty"}, id);

  reasons_set_burst(session_bucket, 16'd4);
  reasons_good(session, account, base + 64'd192, 1'b1, REASON_NONE, {name, ": three tokens"}, id);
  opened.push_back(id);
  reasons_set_burst(session_bucket, 16'd1);
  reasons_good(session, account, base + 64'd100, 1'b1, REASON_NONE,
               {name, ": two clipped to one a step back"}, id);
  opened.push_back(id);
  reasons_good(session, account, base + 64'd100, 1'b0, rate_reason, {name, ": empty again"}, id);
  reasons_set_burst(session_bucket, 16'd2);
  reasons_close(session, account, opened);
endtask

// An account field in range uses its account bucket even when the row is not valid, with that
// row's rate and burst (both 0 here), so the state row takes the order's tod.
task automatic reasons_invalid_account(logic [63:0] base);
  int unsigned sequence_number;
  image_t image;
  logic [1:0] resp;
  account_state_t state;
  reasons_send(make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(REASONS_OPEN), 16'(day_accounts + 1),
                                16'd0, reasons_id()),
               make_order_beat1(good_price(0), good_quantity(0, 1)), FRAME_NORMAL, base,
               sequence_number);
  reasons_expect(sequence_number, 1'b0, REASON_UNKNOWN_ACCOUNT, "account row not valid");
  table_read(TABLE_ACCOUNT_STATE, day_accounts + 1, image, resp);
  if (resp !== RESP_OKAY) tb_error("account state READ of an invalid account refused");
  state = image[ACCOUNT_STATE_WIDTH-1:0];
  if (state.bucket_time !== base || state.bucket_level !== '0)
    tb_error($sformatf("invalid account bucket: level %012h time %016h, expected 0 and %016h",
                       state.bucket_level, state.bucket_time, base));
endtask

// The age is taken modulo 2^64 across the wrap of the tod.
task automatic reasons_stale_wrap();
  logic [63:0] stamp;
  logic [63:0] id;
  int unsigned first_wrap_sequence;
  stamp = 64'hffff_ffff_ffff_ff9c;
  u_tod.set(stamp);
  wait_cycles(1);
  void'(send_reference(REASONS_STALE_INSTRUMENT, reference_price[REASONS_STALE_INSTRUMENT]));
  wait_sources_idle();
  wait_cycles(PHASES);
  id = reasons_id();
  reasons_send(make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(REASONS_OPEN), 16'(REASONS_OPEN),
                                16'(REASONS_STALE_INSTRUMENT), id),
               make_order_beat1(good_price(REASONS_STALE_INSTRUMENT),
                                good_quantity(REASONS_STALE_INSTRUMENT, 1)), FRAME_NORMAL,
               stamp + REASONS_MAX_AGE, first_wrap_sequence);
  reasons_expect(first_wrap_sequence, 1'b1, REASON_NONE, "stale across the wrap: age the maximum");
  void'(send_fill(REASONS_OPEN, REASONS_OPEN, REASONS_STALE_INSTRUMENT, id,
                  good_price(REASONS_STALE_INSTRUMENT), good_quantity(REASONS_STALE_INSTRUMENT, 1),
                  1'b1));
  reasons_send(make_order_beat0(ORDER_NEW, SIDE_BUY, 8'(REASONS_OPEN), 16'(REASONS_OPEN),
                                16'(REASONS_STALE_INSTRUMENT), reasons_id()),
               make_order_beat1(good_price(REASONS_STALE_INSTRUMENT),
                                good_quantity(REASONS_STALE_INSTRUMENT, 1)), FRAME_NORMAL,
               stamp + REASONS_MAX_AGE + 64'd1, first_wrap_sequence);
  reasons_expect(first_wrap_sequence, 1'b0, REASON_REF_STALE,
                 "stale across the wrap: one above the maximum");
endtask

// WIDE REFILL ARITHMETIC
// Both buckets of an order hold the same rate, burst and history, so either one computing a
// wrong level changes the verdict.
task automatic reasons_slow_step(logic [63:0] tod, bit accept, string what,
                                 ref logic [63:0] opened[$]);
  logic [63:0] id;
  reasons_good(REASONS_SLOW_SESSION, REASONS_SLOW_ACCOUNT, tod, accept, REASON_SESSION_RATE,
               {"slow bucket: ", what}, id);
  if (accept) opened.push_back(id);
endtask

task automatic reasons_fast_step(logic [63:0] tod, bit accept, string what,
                                 ref logic [63:0] opened[$]);
  logic [63:0] id;
  reasons_good(REASONS_FAST_SESSION, REASONS_FAST_ACCOUNT, tod, accept, REASON_SESSION_RATE,
               {"fast bucket: ", what}, id);
  if (accept) opened.push_back(id);
endtask

task automatic reasons_arithmetic();
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] e;
  logic [63:0] h;
  logic [63:0] f0;
  logic [63:0] opened[$];
  logic [63:0] spans[3] = '{64'h2_0000_0000, 64'h2_0000_0000_0000, 64'h4000_0000_0000_0000};

  // One fraction unit per ns from a bucket left at 0 by reset, at time 0.
  a = 64'h4000_0000;
  b = a + 64'h1_8000_0000;
  reasons_slow_step(a, 1'b0, "a quarter token", opened);
  reasons_slow_step(b, 1'b1, "1.75 tokens after 1.5 * 2^32 ns", opened);
  reasons_slow_step(b + 64'h3fff_ffff, 1'b0, "one unit short, from a kept fraction", opened);
  reasons_slow_step(b + 64'h4000_0000, 1'b1, "exactly one token", opened);
  e = b + 64'h4000_0000 + 64'h7fff_ffff_ffff_ffff;
  reasons_slow_step(e, 1'b1, "2^63 - 1 ns ahead, clipped to the burst", opened);
  reasons_slow_step(e + 64'h8000_0000_0000_0000, 1'b1, "2^63 ns ahead is a step back", opened);
  reasons_slow_step(e + 64'h8000_0000_0000_0001, 1'b0, "one unit", opened);
  h = e + 64'h8000_0000_0000_0001 + 64'h8000_0000_0000_0001;
  reasons_slow_step(h, 1'b0, "2^63 + 1 ns ahead refills nothing", opened);
  reasons_slow_step(h + 64'hffff_ffff, 1'b1, "the last unit of a token", opened);
  reasons_close(REASONS_SLOW_SESSION, REASONS_SLOW_ACCOUNT, opened);
  opened.delete();

  // Half a token per ns, from an empty bucket each time, over spans whose products are exact
  // multiples of 2^64, 2^80 and 2^93 tokens' fraction units.
  f0 = 64'd3_000_000_000;
  reasons_fast_step(f0, 1'b1, "first order", opened);
  reasons_fast_step(f0, 1'b0, "empty", opened);
  foreach (spans[index]) begin
    f0 = f0 + spans[index];
    reasons_fast_step(f0, 1'b1, $sformatf("%0h ns ahead", spans[index]), opened);
    reasons_fast_step(f0, 1'b0, "empty again", opened);
  end
  reasons_close(REASONS_FAST_SESSION, REASONS_FAST_ACCOUNT, opened);
endtask

// CONFIGURATION
task automatic reasons_start();
  account_row_t account;
  start_gate();
  start_of_day(4, 5, 5);
  set_enable(1'b0);

  account = make_account(3'd0);
  account.long_limit = REASONS_LONG_LIMIT;
  load_account(REASONS_OPEN, account);
  account = make_account(3'd1);
  account.long_limit = REASONS_LONG_LIMIT;
  account.rate = REASONS_SWEEP_RATE;
  account.burst = 16'd2;
  load_account(REASONS_SWEEP_ACCOUNT, account);
  account = make_account(3'd2);
  account.burst = 16'd0;
  load_account(REASONS_EMPTY_ACCOUNT, account);
  account = make_account(3'd3);
  account.rate = 32'd1;
  account.burst = 16'd2;
  load_account(REASONS_SLOW_ACCOUNT, account);
  account = make_account(3'd4);
  account.rate = 32'h8000_0000;
  account.burst = 16'd1;
  load_account(REASONS_FAST_ACCOUNT, account);

  set_session(REASONS_SWEEP_SESSION, 1'b1, REASONS_SWEEP_RATE, 16'd2);
  set_session(REASONS_EMPTY_SESSION, 1'b1, 32'hffff_ffff, 16'd0);
  set_session(REASONS_SLOW_SESSION, 1'b1, 32'd1, 16'd2);
  set_session(REASONS_FAST_SESSION, 1'b1, 32'h8000_0000, 16'd1);
  set_max_age(64'hffff_ffff_ffff_ffff);
  commit_and_drain();
  set_enable(1'b1);

  void'(send_reference(REASONS_MISSING_INSTRUMENT, 0, 1'b1));
  wait_sources_idle();
  wait_cycles(PHASES);
endtask

task automatic test_bucket_reasons();
  logic [63:0] base;
  account_state_t state;
  image_t image;
  logic [1:0] resp;
  int unsigned cases = 0;
  int unsigned rows[3] = '{REASONS_SWEEP_ACCOUNT, REASONS_SLOW_ACCOUNT, REASONS_FAST_ACCOUNT};

  reasons_start();
  u_tod.frozen = 1'b1;
  base = 64'd10_000_000_000;

  // REASON SWEEP, SESSION BUCKET THEN ACCOUNT BUCKET
  for (int bucket = 1; bucket >= 0; bucket--) begin
    for (int kind = SWEEP_TRUNCATED; kind <= SWEEP_OTHER_RATE; kind++) begin
      // a session is disabled only in the session sweep, since the account case would also
      // need its account out of use
      if (bucket == 0 && kind == SWEEP_SESSION_OFF) continue;
      if (bucket == 0 && kind == SWEEP_ACCOUNT_RANGE) continue;
      reasons_case(sweep_case_e'(kind), bit'(bucket), base);
      base += REASONS_CASE_SPACING;
      cases++;
    end
  end

  // TOD OF THE ARRIVAL CYCLE
  reasons_tod_edge(1'b1, base);
  base += REASONS_CASE_SPACING;
  reasons_tod_edge(1'b0, base);
  base += REASONS_CASE_SPACING;
  set_max_age(REASONS_MAX_AGE);
  commit_and_drain();
  reasons_stale_edge(base);
  base += REASONS_CASE_SPACING;
  reasons_stale_wrap();
  set_max_age(64'hffff_ffff_ffff_ffff);
  commit_and_drain();

  // ADJACENT WINDOWS, LOWERED BURSTS AND AN INVALID ACCOUNT
  for (int bucket = 1; bucket >= 0; bucket--) begin
    reasons_back_to_back(bit'(bucket), base);
    base += REASONS_CASE_SPACING;
    reasons_burst_lowered(bit'(bucket), base);
    base += REASONS_CASE_SPACING;
  end
  reasons_invalid_account(base);
  base += REASONS_CASE_SPACING;

  // WIDE REFILLS
  reasons_arithmetic();

  // The account rows keep the exact level and time, which the model compares on READ.
  u_tod.set(base);
  u_tod.frozen = 1'b0;
  foreach (rows[index]) begin
    table_read(TABLE_ACCOUNT_STATE, rows[index], image, resp);
    if (resp !== RESP_OKAY) tb_error($sformatf("account state %0d READ refused", rows[index]));
    state = image[ACCOUNT_STATE_WIDTH-1:0];
    tb_note($sformatf("account %0d bucket level %012h time %016h", rows[index],
                      state.bucket_level, state.bucket_time));
  end

  drain();
  final_checks();

  // Each verdict against the rule read straight from the spec, on top of the model.
  foreach (reasons_expected[index]) begin
    reasons_expect_t expected = reasons_expected[index];
    logic [REASON_WIDTH:0] seen;
    if (!u_scoreboard.verdict_log.exists(expected.sequence_number)) begin
      tb_error($sformatf("%s: no verdict for sequence %0d", expected.what,
                         expected.sequence_number));
      continue;
    end
    seen = u_scoreboard.verdict_log[expected.sequence_number];
    if (seen !== {expected.accept, expected.reason})
      tb_error($sformatf("%s: accept %0b reason %02h, expected accept %0b reason %02h",
                         expected.what, seen[REASON_WIDTH], seen[REASON_WIDTH-1:0],
                         expected.accept, expected.reason));
  end
  tb_note($sformatf("bucket reasons: %0d sweep cases, %0d verdicts checked by rule", cases,
                    reasons_expected.size()));
endtask
