localparam int unsigned RACE_ACCOUNT = 2;
localparam int unsigned RACE_EMPTY_ACCOUNT = 6;  // killed first to start the walk of a mid-walk case
localparam int unsigned RACE_IDLE_SET = 0;  // a walk from idle visits set 0 first
localparam int unsigned RACE_MID_SET = 6;
localparam int unsigned RACE_LATER_SETS = 3;  // from the raced set to the set of the last entry
localparam int unsigned RACE_DROPPED = 4;  // visits dropped behind a visit that leaves entries
localparam int unsigned RACE_EXTRA_VISITS = 5;  // at most, for the raced set

typedef struct {
  bit mid_walk;
  int unsigned kill_phase;  // phase of the cycle the kill write is accepted
  int offset;  // client cancel arrival minus that cycle
} race_case_t;

longint race_latency;  // visit slot to gate cancel valid on egress, from the first case
bit race_latency_known;
int unsigned race_hits;
int unsigned race_revisits;

function automatic int unsigned race_count(int unsigned from, rate_key_t key);
  int unsigned count = 0;
  for (int unsigned index = from; index < rate_cancel_keys.size(); index++)
  if (rate_cancel_keys[index] == key) count++;
  return count;
endfunction

function automatic longint race_valid_of(int unsigned from, rate_key_t key);
  for (int unsigned index = from; index < rate_cancel_keys.size(); index++)
  if (rate_cancel_keys[index] == key) return longint'(rate_cancel_valid[index]);
  return -1;
endfunction

// One kill of the account, with its entries X and Y in ways 0 and 1 of the raced set and W three
// sets above it, and a client cancel of X placed against the kill write. When the cancel arrives
// in the window of the lap's first visit and is not killed, that visit is the one that would have
// marked X, and X must get no gate cancel while Y and W get exactly one each.
task automatic race_case(race_case_t trial, ref logic [63:0] next_id);
  int unsigned set;
  logic [63:0] x_id;
  logic [63:0] y_id;
  logic [63:0] w_id;
  rate_key_t x_key;
  rate_key_t y_key;
  rate_key_t w_key;
  longint unsigned start;
  longint unsigned tw;
  longint unsigned tw_walk;
  longint unsigned tw_plan;
  longint unsigned t0;
  longint unsigned first_slot;
  longint y_delay;
  longint w_delay;
  longint unsigned sequence_number;
  logic [1:0] resp;
  int unsigned from;
  int tag;
  bit accepted;
  bit hit;
  logic [REASON_WIDTH:0] verdict;
  string name;

  set = trial.mid_walk ? RACE_MID_SET : RACE_IDLE_SET;
  name = $sformatf(
      "%s, kill at phase %0d, cancel at %0d",
      trial.mid_walk ? "lap starting mid-walk" : "walk from idle",
      trial.kill_phase,
      trial.offset
  );

  // ENTRIES
  x_id = exposure_id_in_set(0, set, next_id);
  y_id = exposure_id_in_set(2, set, x_id + 1);
  w_id = exposure_id_in_set(1, set + RACE_LATER_SETS, y_id + 1);
  next_id = w_id + 1;
  x_key = {8'd0, x_id};
  y_key = {8'd2, y_id};
  w_key = {8'd1, w_id};
  void'(send_new(0, RACE_ACCOUNT, 1, 1'b0, x_id, good_price(1), good_quantity(1, 1)));
  void'(send_new(2, RACE_ACCOUNT, 2, 1'b1, y_id, good_price(2), good_quantity(2, 1)));
  void'(send_new(1, RACE_ACCOUNT, 3, 1'b0, w_id, good_price(3), good_quantity(3, 1)));
  wait_sources_idle();
  wait_cycles(60);
  sequence_number = orders_seen;
  from = rate_cancel_keys.size();

  // KILL AND CLIENT CANCEL
  // A mid-walk case first starts a walk over an empty scope from idle, whose visit to the raced
  // set takes the slot of window 6 of that walk.
  if (trial.mid_walk) begin
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'(RACE_EMPTY_ACCOUNT));
    rate_kill_at_phase(REG_KILL_ACCOUNT, 32'd1, 0, tw_walk);
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'(RACE_ACCOUNT));
    first_slot = rate_window_end_after(tw_walk + 1) + PHASES * set;
    tw_plan = first_slot - (PHASES - 1) + trial.kill_phase;
  end else begin
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'(RACE_ACCOUNT));
    @(posedge clk);
    tw_plan = cycle + 12;
    while (phase_of(tw_plan) != trial.kill_phase) tw_plan++;
    first_slot = rate_window_end_after(tw_plan + 1);
  end
  tag = send_cancel(0, RACE_ACCOUNT, 1, 1'b0, x_id, ANY_PHASE, tw_plan + longint'(trial.offset));
  start = tw_plan - kill_write_latency;
  if (start <= cycle + 1) tb_error($sformatf("%s: too late to place the kill write", name));
  wait_until_cycle(start);
  u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, tw);
  wait_taken(tag, t0);
  if (tw != tw_plan || t0 != tw_plan + longint'(trial.offset))
    tb_error($sformatf(
             "%s: kill accepted at %0d and cancel at %0d, planned %0d and %0d",
             name,
             tw,
             t0,
             tw_plan,
             tw_plan + longint'(trial.offset)
             ));
  hit = trial.offset <= 0 && walk_window_of(t0) == walk_window_of(first_slot);

  rate_poll_walk();
  rate_check_fall(name, tw + 1, trial.mid_walk ? first_slot - PHASES : tw + 1,
                  OPEN_SETS + RACE_EXTRA_VISITS, from, !trial.mid_walk);
  wait_cycles(2 * SKID_DEPTH);

  // OUTCOME
  // A cancel that arrives in or before the cycle of the kill write is never killed.
  verdict = u_scoreboard.verdict_log.exists(
      sequence_number
  ) ? u_scoreboard.verdict_log[sequence_number] : 'x;
  accepted = verdict === {1'b1, REASON_NONE};
  if (trial.offset <= 0 && !accepted)
    tb_error($sformatf("%s: client cancel not accepted (verdict %0h)", name, verdict));
  if (trial.offset > 0 && verdict !== {1'b0, REASON_KILL_ACCOUNT})
    tb_error($sformatf("%s: client cancel after the kill gave verdict %0h", name, verdict));
  if (race_count(from, x_key) != (accepted ? 0 : 1))
    tb_error($sformatf(
             "%s: %0d gate cancels of X, expected %0d", name, race_count(from, x_key), !accepted));
  if (race_count(from, y_key) != 1 || race_count(from, w_key) != 1)
    tb_error($sformatf(
             "%s: %0d gate cancels of Y and %0d of W, expected one each",
             name,
             race_count(
                 from, y_key
             ),
             race_count(
                 from, w_key
             )
             ));
  if (rate_cancel_keys.size() - from != (accepted ? 2 : 3))
    tb_error($sformatf("%s: %0d gate cancels in all", name, rate_cancel_keys.size() - from));

  // VISIT TIMING
  // Y leaves either from the lap's first visit or from the revisit after the dropped visits.
  y_delay = race_valid_of(from, y_key) - longint'(first_slot);
  w_delay = race_valid_of(from, w_key) - longint'(first_slot + PHASES * RACE_LATER_SETS);
  if (!race_latency_known) begin
    race_latency = w_delay;
    race_latency_known = 1'b1;
  end
  if (hit) race_hits++;
  if (y_delay == race_latency + PHASES * (RACE_DROPPED + 1)) race_revisits++;
  tb_note($sformatf(
          "walk_client_cancel: %s: cancel %s, %s, Y left %0d and W %0d cycles after their first visits' slots (%0d without a revisit)",
          name,
          accepted ? "accepted" : "killed",
          hit ? "same window as the visit" : "not in the visit's window",
          y_delay,
          w_delay,
          race_latency
          ));

  // CLOSE THE ENTRIES
  rate_clear_account(RACE_ACCOUNT);
  if (trial.mid_walk) rate_clear_account(RACE_EMPTY_ACCOUNT);
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, RACE_ACCOUNT, 1, x_id));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 2, RACE_ACCOUNT, 2, y_id));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 1, RACE_ACCOUNT, 3, w_id));
  wait_sources_idle();
  wait_cycles(60);
endtask

task automatic test_walk_client_cancel();
  race_case_t cases[$] = '{
      '{1'b0, 0, -2},
      '{1'b0, 0, 0},
      '{1'b0, 1, -1},
      '{1'b0, 1, 0},
      '{1'b0, 2, -2},
      '{1'b0, 3, -3},
      '{1'b0, 0, 1},
      '{1'b1, 0, 0},
      '{1'b1, 1, -1},
      '{1'b1, 2, -2},
      '{1'b1, 0, -3}
  };
  logic [63:0] next_id = 64'd90000;

  rate_watch_egress();
  start_gate();
  start_of_day(8, 8, 4);
  kill_measure_write_latency();

  foreach (cases[index]) race_case(cases[index], next_id);
  if (race_hits == 0) tb_error("no client cancel arrived in the window of the visit it raced");
  tb_note($sformatf(
          "walk_client_cancel: %0d of %0d cases raced the visit, %0d revisited the set",
          race_hits,
          cases.size(),
          race_revisits
          ));

  drain();
  final_checks();
endtask

// CANCEL REJECT UNDER A KILL
localparam int unsigned REJECT_ACCOUNT = 2;
localparam int unsigned REJECT_OTHER_ACCOUNT = 3;
localparam int unsigned REJECT_EMPTY_ACCOUNT = 4;
localparam int unsigned REJECT_REARM_CYCLES = 18;  // after the last cycle of the reject's window
localparam int unsigned REJECT_LOTS = 3;

function automatic rate_key_t reject_key(order_info_t entry);
  return {8'(entry.session), entry.id};
endfunction

function automatic order_info_t reject_entry(int unsigned session, int unsigned account,
                                             int unsigned instrument, bit sell, int unsigned set,
                                             ref logic [63:0] next_id);
  order_info_t entry;
  entry.session = session;
  entry.account = account;
  entry.instrument = instrument;
  entry.sell = sell;
  entry.id = exposure_id_in_set(session, set, next_id);
  entry.price = good_price(instrument);
  entry.quantity = good_quantity(instrument, REJECT_LOTS);
  next_id = entry.id + 1;
  return entry;
endfunction

// The exchange rejects the gate cancel of `rejected`, and `filled` takes one lot in the next
// window, before the rearm. Nothing else arrives until STATUS.walking falls, so the lap from the
// rearm cycle ts is held to the bound of a walk from idle. Exactly one gate cancel may follow, the
// one of `rejected`.
task automatic reject_lap(string name, order_info_t rejected, order_info_t filled);
  longint unsigned planned;
  longint unsigned taken;
  longint unsigned window_end;
  longint unsigned fill_taken;
  longint unsigned ts;
  longint unsigned bound;
  int unsigned from;
  int unsigned seen;
  int unsigned allowed;
  int unsigned required;
  int tag;

  from = rate_cancel_keys.size();
  seen = race_count(0, reject_key(rejected));
  @(posedge clk);
  planned = cycle + 8;
  tag = send_answer(
      REPORT_REJECT,
      ORDER_CANCEL,
      rejected.session,
      rejected.account,
      rejected.instrument,
      rejected.id,
      0,
      0,
      ANY_PHASE,
      planned
  );
  u_report_source.wait_taken(tag, taken);
  window_end = rate_window_end_after(taken - 1);
  ts = window_end + REJECT_REARM_CYCLES;
  tag = send_fill(
      filled.session,
      filled.account,
      filled.instrument,
      filled.id,
      filled.price,
      good_quantity(
          filled.instrument, 1
      ),
      1'b0,
      ORDER_NEW,
      ANY_PHASE,
      window_end + 1
  );
  u_report_source.wait_taken(tag, fill_taken);
  if (fill_taken >= ts)
    tb_error($sformatf("%s: fill taken at %0d, not before the rearm at %0d", name, fill_taken, ts));

  // The model must hold the second cancel as due, not merely allowed.
  model.cancel_bounds(8'(rejected.session), rejected.id, allowed, required);
  if (required != seen + 1 || allowed != seen + 1)
    tb_error($sformatf(
             "%s: model allows %0d and requires %0d gate cancels after the reject, %0d seen",
             name,
             allowed,
             required,
             seen
             ));

  // WALK FROM THE REARM
  wait_until_cycle(ts + 2);
  rate_poll_walk();
  if (!rate_reads[0].walking)
    tb_error($sformatf("%s: STATUS.walking read 0 after the rearm at %0d", name, ts));
  rate_check_fall(name, ts, ts, OPEN_SETS, from);

  // ONE GATE CANCEL, FOR THE REJECTED ORDER
  bound = ts + PHASES * OPEN_SETS + RATE_FALL_SLACK;
  if (rate_cancel_keys.size() - from != 1 || race_count(from, reject_key(rejected)) != 1)
    tb_error($sformatf(
             "%s: %0d gate cancels after the reject, %0d of the rejected order, expected 1 and 1",
             name,
             rate_cancel_keys.size() - from,
             race_count(
                 from, reject_key(rejected)
             )
             ));
  else if (rate_cancel_valid[from] > bound)
    tb_error($sformatf(
             "%s: second gate cancel valid at %0d, past ts + 4V + 20 = %0d",
             name,
             rate_cancel_valid[from],
             bound
             ));
  else
    tb_note($sformatf(
            "walk_cancel_reject: %s: rearm at ts = reject window end + %0d, second gate cancel valid at ts + %0d, bound ts + %0d",
            name,
            REJECT_REARM_CYCLES,
            rate_cancel_valid[from] - ts,
            bound - ts
            ));
endtask

task automatic test_walk_cancel_reject();
  logic [63:0] next_id = 64'd95000;
  order_info_t other;
  order_info_t first;
  order_info_t second;
  order_info_t third;
  order_info_t entries[$];
  int unsigned cancels_expected[4] = '{0, 2, 2, 1};
  rate_key_t expected[$];
  int unsigned sequence_number;
  int unsigned from;

  rate_watch_egress();
  start_gate();
  start_of_day(8, 8, 4);
  kill_measure_write_latency();

  // ENTRIES
  // The first order shares its set with an order of an account that is never killed, in the way
  // below it, so its visit must pass over that way.
  other = reject_entry(3, REJECT_OTHER_ACCOUNT, 4, 1'b0, 5, next_id);
  first = reject_entry(0, REJECT_ACCOUNT, 1, 1'b0, 5, next_id);
  second = reject_entry(2, REJECT_ACCOUNT, 2, 1'b1, 9, next_id);
  third = reject_entry(1, REJECT_ACCOUNT, 3, 1'b0, 12, next_id);
  entries = '{other, first, second, third};
  sequence_number = 32'(orders_seen);
  foreach (entries[index])
    void'(send_new(
        entries[index].session,
        entries[index].account,
        entries[index].instrument,
        entries[index].sell,
        entries[index].id,
        entries[index].price,
        entries[index].quantity
    ));
  wait_sources_idle();
  wait_cycles(60);
  foreach (entries[index])
    if (u_scoreboard.verdict_log[sequence_number+index] !== {1'b1, REASON_NONE})
      tb_error($sformatf("order %0d of the test was not accepted", index));

  // KILL AND FIRST WALK
  from = rate_cancel_keys.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(REJECT_ACCOUNT));
  rate_walk("kill with three orders to cancel", REG_KILL_ACCOUNT, 32'd1, 0, OPEN_SETS);
  expected = '{reject_key(first), reject_key(second), reject_key(third)};
  rate_check_cancels("kill with three orders to cancel", from, expected);

  // REJECT OF THE FIRST ORDER'S CANCEL
  reject_lap("reject of the first order's cancel", first, first);

  // REJECT OF THE SECOND ORDER'S CANCEL
  // The first order has its second cancel pending, so this lap must leave it alone although it
  // fills again.
  reject_lap("reject of the second order's cancel, first order pending", second, first);

  // CANCEL ACKS, THEN A LAP OVER THE CLOSED ORDERS
  void'(send_answer(
      REPORT_CANCEL_ACK, ORDER_CANCEL, first.session, first.account, first.instrument, first.id
  ));
  void'(send_answer(
      REPORT_CANCEL_ACK, ORDER_CANCEL, second.session, second.account, second.instrument, second.id
  ));
  void'(send_answer(
      REPORT_CANCEL_ACK, ORDER_CANCEL, third.session, third.account, third.instrument, third.id
  ));
  wait_sources_idle();
  wait_cycles(60);
  from = rate_cancel_keys.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(REJECT_EMPTY_ACCOUNT));
  rate_walk("kill after the cancel acks", REG_KILL_ACCOUNT, 32'd1, 2, OPEN_SETS);
  if (rate_cancel_keys.size() != from)
    tb_error($sformatf("%0d gate cancels after the cancel acks", rate_cancel_keys.size() - from));
  foreach (entries[index])
    if (race_count(0, reject_key(entries[index])) != cancels_expected[index])
      tb_error($sformatf(
               "order %0d of the test got %0d gate cancels, expected %0d",
               index,
               race_count(
                   0, reject_key(entries[index])
               ),
               cancels_expected[index]
               ));

  rate_clear_account(REJECT_EMPTY_ACCOUNT);
  rate_clear_account(REJECT_ACCOUNT);
  drain();
  final_checks();
endtask
