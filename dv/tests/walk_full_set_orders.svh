localparam int unsigned FULL_SET = 0;
localparam int unsigned FULL_KILLED_ACCOUNT = 1;
localparam int unsigned FULL_OTHER_ACCOUNT = 2;
localparam int unsigned FULL_ENTRY_SESSION = 2;
localparam int unsigned FULL_OTHER_SESSION = 0;
localparam int unsigned FULL_REPORT_SESSION = 3;
localparam int unsigned FULL_REPORT_ACCOUNT = 5;  // named only by the unknown reports
localparam int unsigned FULL_VISITS = OPEN_SETS + WAYS + RATE_EXTRA_VISITS;
localparam int unsigned FULL_KILL_LEAD = 40;  // cycles from planning to the kill bit rising
localparam int unsigned REVISIT_REPORT_WINDOWS = 5;

// Orders that name the full set
localparam int FULL_NEW_IN_SET = 0;  // fresh id of another account's session
localparam int FULL_DUPLICATE = 1;  // key of an entry, from another account
localparam int FULL_CANCEL = 2;  // of an entry, by another account before the kill
localparam int FULL_REPLACE = 3;

typedef struct {
  longint offset;  // arrival relative to the slot of the walk's first visit
  int kind;
} full_order_t;

typedef struct {
  int unsigned instrument;
  bit sell;
  logic [63:0] id;
} full_entry_t;

full_entry_t full_entries[$];
logic [63:0] full_next_id = 64'h5e70_0000;

function automatic logic [63:0] full_id_in_set(int unsigned session);
  logic [63:0] id;
  id = full_next_id;
  while (erd_model_pkg::open_set_of(SESSION_INDEX_WIDTH'(session), id) != FULL_SET) id++;
  full_next_id = id + 1;
  return id;
endfunction

function automatic string full_kill_name(bit pin);
  if (pin) return "kill pin";
  return "account kill";
endfunction

function automatic string full_kind_name(int kind);
  case (kind)
    FULL_NEW_IN_SET: return "new order of another account";
    FULL_DUPLICATE: return "duplicate of an entry's key";
    FULL_CANCEL: return "cancel of an entry";
    default: return "replace of an entry";
  endcase
endfunction

// SET-UP
// Four entries of the killed account fill the set, in way order.
task automatic full_fill_set(output rate_key_t expected[$]);
  full_entry_t entry;
  int tag;
  full_entries.delete();
  expected.delete();
  for (int unsigned way = 0; way < WAYS; way++) begin
    entry.instrument = 1 + way;
    entry.sell = way[0];
    entry.id = full_id_in_set(FULL_ENTRY_SESSION);
    tag = send_new(
        FULL_ENTRY_SESSION,
        FULL_KILLED_ACCOUNT,
        entry.instrument,
        entry.sell,
        entry.id,
        good_price(
            entry.instrument
        ),
        good_quantity(
            entry.instrument, 1)
    );
    round_expect(tag, REASON_NONE, "entry of the full set");
    full_entries.push_back(entry);
    expected.push_back({8'(FULL_ENTRY_SESSION), entry.id});
  end
  wait_sources_idle();
  round_wait_checks();
  wait_cycles(4 * PHASES);
endtask

task automatic full_close_set();
  order_entry_t entry;
  foreach (full_entries[index])
    if (model.get_order(8'(FULL_ENTRY_SESSION), full_entries[index].id, entry))
      void'(send_answer(
          REPORT_CANCEL_ACK,
          ORDER_CANCEL,
          FULL_ENTRY_SESSION,
          FULL_KILLED_ACCOUNT,
          full_entries[index].instrument,
          full_entries[index].id
      ));
  wait_sources_idle();
  wait_cycles(16 * PHASES);
endtask

// ORDERS INTO THE SET
// Every one of them is rejected. A cancel or replace comes from another account until the kill
// bit is set, so that it never sets a cancel pending flag, and from the entry's own account after.
function automatic int full_send(full_order_t order, int unsigned index, longint unsigned at,
                                 longint unsigned tr, bit pin, output logic [7:0] reason);
  full_entry_t entry;
  bit killed;
  logic [63:0] id;
  int unsigned account;
  entry  = full_entries[index%WAYS];
  killed = at >= tr;
  case (order.kind)
    FULL_NEW_IN_SET: begin
      id = full_id_in_set(FULL_OTHER_SESSION);
      reason = pin && killed ? REASON_KILL_GLOBAL : REASON_ORDER_SET_FULL;
      return send_new(
          FULL_OTHER_SESSION,
          FULL_OTHER_ACCOUNT,
          entry.instrument,
          1'b0,
          id,
          good_price(
              entry.instrument
          ),
          good_quantity(
              entry.instrument, 1
          ),
          ANY_PHASE,
          at
      );
    end
    FULL_DUPLICATE: begin
      reason = pin && killed ? REASON_KILL_GLOBAL : REASON_DUPLICATE;
      return send_new(
          FULL_ENTRY_SESSION,
          FULL_OTHER_ACCOUNT,
          entry.instrument,
          entry.sell,
          entry.id,
          good_price(
              entry.instrument
          ),
          good_quantity(
              entry.instrument, 1
          ),
          ANY_PHASE,
          at
      );
    end
    default: begin
      account = killed ? FULL_KILLED_ACCOUNT : FULL_OTHER_ACCOUNT;
      if (!killed) reason = REASON_UNKNOWN_ORDER;
      else reason = pin ? REASON_KILL_GLOBAL : REASON_KILL_ACCOUNT;
      if (order.kind == FULL_CANCEL)
        return send_cancel(
            FULL_ENTRY_SESSION, account, entry.instrument, entry.sell, entry.id, ANY_PHASE, at
        );
      return send_replace(
          FULL_ENTRY_SESSION,
          account,
          entry.instrument,
          entry.sell,
          entry.id,
          good_price(
              entry.instrument
          ),
          good_quantity(
              entry.instrument, 2
          ),
          ANY_PHASE,
          at
      );
    end
  endcase
endfunction

// ONE CASE
// The set is filled, the kill bit is planned to rise at the end of cycle tr, and the orders and
// the unknown reports are placed around the walk's first visit, which takes the slot of the first
// window that ends after tr. Orders take no report slot, so the walk launches a visit in every
// window without a report, and each report window moves the walk on by one window. Set 0 is found
// with four markable entries, so the walk takes at most 16 + 4 + 3 visits, and STATUS.walking
// must read 0 by tr + 4 (V + R) + 20, with R the report windows. Every entry must get its gate
// cancel, in way order.
task automatic full_case(string name, bit pin, int unsigned kill_phase, full_order_t orders[$],
                         int unsigned held_windows);
  rate_key_t expected[$];
  longint unsigned tr;
  longint unsigned tw;
  longint unsigned first_slot;
  longint unsigned at;
  longint earliest;
  longint unsigned order_at[$];
  longint unsigned report_at[$];
  logic [7:0] reason;
  logic [1:0] resp;
  int order_tags[$];
  int report_tags[$];
  int unsigned first_cancel;
  string times;

  full_fill_set(expected);
  first_cancel = rate_cancel_keys.size();
  if (!pin) reg_write(REG_KILL_ACCOUNT_INDEX, 32'(FULL_KILLED_ACCOUNT));

  // PLAN
  earliest = 0;
  foreach (orders[index]) if (orders[index].offset < earliest) earliest = orders[index].offset;
  @(posedge clk);
  tr = cycle + longint'(FULL_KILL_LEAD) + longint'(-earliest);
  while (phase_of(tr) != kill_phase) tr++;
  first_slot = rate_window_end_after(tr);
  foreach (orders[index]) begin
    at = longint'(first_slot) + orders[index].offset;
    order_tags.push_back(full_send(orders[index], index, at, tr, pin, reason));
    order_at.push_back(at);
    round_expect(order_tags[$], reason, $sformatf(
                 "%s: %s at tr %s %0d",
                 name,
                 full_kind_name(
                     orders[index].kind
                 ),
                 at >= tr ? "+" : "-",
                 at >= tr ? at - tr : tr - at
                 ));
  end
  for (int unsigned window = 1; window <= held_windows; window++) begin
    at = first_slot + PHASES * (window - 1) + 1 + $urandom_range(PHASES - 1);
    report_tags.push_back(send_answer(
                          REPORT_ACK,
                          ORDER_NEW,
                          FULL_REPORT_SESSION,
                          FULL_REPORT_ACCOUNT,
                          1,
                          64'hfeed_0000 + 64'(window),
                          0,
                          0,
                          ANY_PHASE,
                          at
                          ));
    report_at.push_back(at);
  end

  // KILL
  if (pin) begin
    wait_until_cycle(tr - 2);
    #(HALF_PERIOD / 2);
    kill_pin = 1'b1;
    wait_cycles(6);
    @(negedge clk);
    kill_pin = 1'b0;
  end else begin
    wait_until_cycle(tr - 1 - longint'(kill_write_latency));
    u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, tw);
    if (tw + 1 != tr)
      tb_error($sformatf("%s: kill accepted at %0d, planned for %0d", name, tw, tr - 1));
  end

  // WALK
  rate_poll_walk();
  rate_check_fall(name, tr, tr, FULL_VISITS + held_windows, first_cancel);
  rate_check_cancels(name, first_cancel, expected);
  times = "";
  for (int unsigned index = first_cancel; index < rate_cancel_valid.size(); index++)
    times = {times, $sformatf(" %0d", rate_cancel_valid[index] - tr)};
  tb_note($sformatf("%s: gate cancels valid at tr +%s", name, times));

  foreach (order_tags[index]) drop_place(name, "order", order_tags[index], order_at[index]);
  foreach (report_tags[index])
    drop_place(name, "report", report_tags[index], report_at[index], 1'b1);
  round_wait_checks();

  // CLEAN-UP
  if (pin) reg_write(REG_KILL_GLOBAL, 32'd0);
  else rate_clear_account(FULL_KILLED_ACCOUNT);
  full_close_set();
endtask

task automatic full_start();
  rate_watch_egress();
  start_gate();
  start_of_day(8, 8, 4);
  kill_measure_write_latency();
endtask

// Rejected orders into the full set in every window, from six windows before the first visit to
// long after the bound, with no report.
task automatic test_walk_full_set_orders();
  full_order_t orders[$];
  full_order_t order;
  longint window_start;
  int kinds[4] = '{FULL_NEW_IN_SET, FULL_DUPLICATE, FULL_CANCEL, FULL_REPLACE};
  int unsigned phases[2] = '{0, 3};
  int unsigned trial = 0;

  full_start();
  foreach (kinds[kind])
    foreach (phases[phase]) begin
      orders.delete();
      for (int window = -6; window < int'(FULL_VISITS) + 40; window++) begin
        window_start = longint'(window) * longint'(PHASES) - longint'(PHASES - 1);
        order.offset = window_start + longint'(phases[phase]);
        order.kind   = kinds[kind];
        orders.push_back(order);
      end
      full_case($sformatf(
                "%s in every window at phase %0d, account kill",
                full_kind_name(
                    kinds[kind]
                ),
                phases[phase]
                ), 1'b0, trial % PHASES, orders, 0);
      trial++;
    end

  orders.delete();
  for (int window = -6; window < int'(FULL_VISITS) + 40; window++) begin
    order.offset = longint'(window) * longint'(PHASES) - longint'(PHASES - 1);
    order.kind   = FULL_NEW_IN_SET;
    orders.push_back(order);
  end
  full_case("new order in every window at phase 0, kill pin", 1'b1, 1, orders, 0);

  round_finish();
endtask

// One new order of another account into the full set, at every cycle from four windows before the
// walk's first visit to the window after it, with the kill from the account's bit and from the pin
// and the bit rising at phases 1 and 3. There is no report.
task automatic test_walk_full_set_one_order();
  full_order_t orders[$];
  full_order_t order;
  int unsigned kill_phases[2] = '{1, 3};

  full_start();
  for (int pin = 0; pin < 2; pin++)
    foreach (kill_phases[phase])
      for (longint offset = -longint'(5 * PHASES - 1); offset <= longint'(PHASES); offset++) begin
        orders.delete();
        order.offset = offset;
        order.kind   = FULL_NEW_IN_SET;
        orders.push_back(order);
        full_case($sformatf(
                  "one new order at first visit %s %0d, %s rising at phase %0d",
                  offset < 0 ? "-" : "+",
                  offset < 0 ? -offset : offset,
                  full_kill_name(
                      1'(pin)
                  ),
                  kill_phases[phase]
                  ), 1'(pin), kill_phases[phase], orders, 0);
      end

  round_finish();
endtask

// The first visit meets new orders into the full set, reports then hold the report slots of the
// five windows after it, and one more order names the set in a window near the first revisit. The
// kill comes from the pin, so that order is rejected with KILL_GLOBAL, and it carries a fresh id of
// the set or the key of an entry. The same single order is also placed with no order before the
// kill, where the first visit finds the set as it stands.
task automatic test_walk_full_set_revisit();
  full_order_t orders[$];
  full_order_t order;
  int kinds[2] = '{FULL_NEW_IN_SET, FULL_DUPLICATE};
  longint first;
  longint last;
  string name;
  longint ahead_first;  // the window just before the first revisit
  longint ahead_last;

  full_start();
  // Cycles of the two windows before the first one free of reports, of it and of the one after
  first = longint'(PHASES * (REVISIT_REPORT_WINDOWS - 2)) + 1;
  last = longint'(PHASES * (REVISIT_REPORT_WINDOWS + 2));
  ahead_first = longint'(PHASES * (REVISIT_REPORT_WINDOWS - 1)) + 1;
  ahead_last = longint'(PHASES * REVISIT_REPORT_WINDOWS);
  for (int with_orders = 1; with_orders >= 0; with_orders--)
    foreach (kinds[kind])
      for (longint offset = first; offset <= last; offset++) begin
        if (!with_orders && (kind != 0 || offset < ahead_first || offset > ahead_last)) continue;
        orders.delete();
        if (with_orders)
          for (longint window = -3; window <= 0; window++) begin
            order.offset = window * longint'(PHASES) - longint'(PHASES - 1);
            order.kind   = FULL_NEW_IN_SET;
            orders.push_back(order);
          end
        order.offset = offset;
        order.kind   = kinds[kind];
        orders.push_back(order);
        name = $sformatf("%s at first visit + %0d", full_kind_name(kinds[kind]), offset);
        if (with_orders) name = {name, ", new orders in the four windows up to the first visit"};
        full_case(name, 1'b1, 1, orders, REVISIT_REPORT_WINDOWS);
      end

  round_finish();
endtask
