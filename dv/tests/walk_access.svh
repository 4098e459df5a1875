localparam int unsigned WALK_KILLED_ACCOUNT = 2;
localparam int unsigned WALK_TRADED_ACCOUNT = 5;
localparam int unsigned WALK_QUIET_ACCOUNT = 7;  // only written through the table window
localparam int unsigned WALK_QUIET_STATE_ROW = 62;
localparam int unsigned WALK_POOL_ORDERS = 6;
localparam int unsigned WALK_MARKS_PER_SET = 2;
localparam int unsigned WALK_RESPONSE_WINDOWS = 6;  // slot window and the five after it
localparam int unsigned WALK_SPARSE_PERIOD = 8;  // windows per idle window at sparse load
localparam int unsigned WALK_EXTRA_WALKS = 2;
localparam int unsigned WALK_EXTRA_READS = 3;

typedef enum int {
  WALK_FULL_LOAD,
  WALK_HALF_LOAD,
  WALK_SPARSE_LOAD
} walk_load_e;

walk_load_e walk_load;
bit walk_feed_on;
bit walk_idle_window[longint unsigned];  // absolute windows the feed leaves idle
longint unsigned walk_report_due[int];  // by report tag
logic [63:0] walk_pool_id[WALK_POOL_ORDERS];
int unsigned walk_report_count;
int unsigned walk_none_forced[$];

int unsigned walk_refused;
int unsigned walk_completed;

function automatic longint unsigned walk_window_of(longint unsigned at);
  return (at - open_cycle) / longint'(PHASES);
endfunction

function automatic longint unsigned walk_window_start(longint unsigned window);
  return open_cycle + window * PHASES;
endfunction

function automatic bit walk_window_busy(longint unsigned window);
  for (int index = report_windows.size() - 1; index >= 0; index--) begin
    if (report_windows[index] == window) return 1'b1;
    if (report_windows[index] < window) break;
  end
  return 1'b0;
endfunction

// REPORT AND ORDER FEEDS
// Reports name only the traded account or no order at all, so the walk over the killed account
// is never disturbed by them.
function automatic void walk_report(longint unsigned at);
  int unsigned pick;
  logic [63:0] id;
  pick = walk_report_count++ % 3;
  id   = walk_pool_id[$urandom_range(WALK_POOL_ORDERS-1)];
  case (pick)
    0:
    walk_report_due[
        send_answer(REPORT_ACK, ORDER_NEW, 1, WALK_TRADED_ACCOUNT, 1, id, 0, 0, 1, at)] = at;
    1:
    walk_report_due[send_fill(1, WALK_TRADED_ACCOUNT, 1, id, good_price(1), good_quantity(1, 1),
                              1'b0, ORDER_NEW, 1, at)] = at;
    default:
    walk_report_due[send_answer(REPORT_ACK, ORDER_NEW, 1, WALK_TRADED_ACCOUNT, 1,
                                64'hdead_0000+64'(at), 0, 0, 1, at)] = at;
  endcase
endfunction

// The report of each window is pushed in the last cycle of the window before, so that a command
// can still mark windows from the second after it onwards as idle.
task automatic walk_feed();
  fork
    forever begin
      longint unsigned window;
      wait_phase(PHASES - 1);
      window = walk_window_of(cycle + 1) + 1;
      if (!walk_feed_on || walk_idle_window.exists(window)) continue;
      if (walk_load == WALK_HALF_LOAD && $urandom_range(1) != 0) continue;
      if (walk_load == WALK_SPARSE_LOAD && window % WALK_SPARSE_PERIOD == 0) continue;
      walk_report(walk_window_start(window) + 1);
    end
    forever begin
      while (!walk_feed_on || u_order_source.items.size() > 2) @(posedge clk);
      void'(send_new(
          1,
          WALK_TRADED_ACCOUNT,
          1,
          1'b0,
          walk_pool_id[$urandom_range(
              WALK_POOL_ORDERS-1
          )],
          good_price(
              1
          ),
          good_quantity(
              1, 100
          ),
          0
      ));
    end
  join_none
endtask

task automatic walk_check_reports(string name);
  longint unsigned taken;
  int checked[$];
  foreach (walk_report_due[tag]) begin
    if (!u_report_source.was_taken(tag)) continue;
    taken = u_report_source.taken_cycle[tag];
    if (taken != walk_report_due[tag])
      tb_error($sformatf("%s: report due at %0d taken at %0d", name, walk_report_due[tag], taken));
    checked.push_back(tag);
  end
  foreach (checked[index]) walk_report_due.delete(checked[index]);
endtask

// STATE-TABLE COMMAND UNDER THE WALK
// The command takes the first idle slot of the 16 windows after it ahead of any visit, so it must
// answer OKAY by the cycle after the fifth window past that slot. Only a command with no idle
// window among the 16 is refused, in the cycle after the 16th window.
task automatic walk_access_case(string name, table_command_e command, int unsigned idle[$],
                                output logic [1:0] resp);
  longint unsigned accepted;
  longint unsigned first;
  longint unsigned answered;
  longint unsigned refusal;
  longint unsigned start;
  longint unsigned first_idle;
  bit any_idle;
  logic [31:0] status;
  bit walking;

  reg_read(REG_STATUS, status);
  walking = status[STATUS_WALKING];
  fork
    table_command(command, resp);
    begin
      access_watch_accept(accepted);
      first = accepted + 1;
      while (phase_of(first) != 0) first++;
      foreach (idle[index]) walk_idle_window[walk_window_of(first)+longint'(idle[index])-1] = 1'b1;
      do @(posedge clk); while (!s_axil_bvalid);
      answered = cycle;
    end
  join
  foreach (idle[index]) walk_idle_window.delete(walk_window_of(first) + longint'(idle[index]) - 1);
  refusal = first + PHASES * ACCESS_WAIT_WINDOWS;

  any_idle = 1'b0;
  first_idle = 0;
  for (int unsigned window = 0; window < ACCESS_WAIT_WINDOWS && !any_idle; window++) begin
    start = first + PHASES * window;
    if (start > answered || walk_window_busy(walk_window_of(start))) continue;
    first_idle = start;
    any_idle   = 1'b1;
  end

  if (resp === RESP_SLVERR) begin
    walk_refused++;
    if (any_idle)
      tb_error($sformatf(
               "%s: refused at %0d, but the window from %0d had an idle report slot",
               name,
               answered,
               first_idle
               ));
    else if (answered != refusal)
      tb_error($sformatf(
               "%s: refused at %0d, expected in the cycle after the 16th window, %0d",
               name,
               answered,
               refusal
               ));
  end else if (resp === RESP_OKAY) begin
    walk_completed++;
    if (!any_idle)
      tb_error($sformatf(
               "%s: answered OKAY at %0d with no idle window after %0d", name, answered, first));
    else if (answered > first_idle + PHASES * WALK_RESPONSE_WINDOWS)
      tb_error($sformatf(
               "%s: answered at %0d, after the bound %0d of its first idle window from %0d",
               name,
               answered,
               first_idle + PHASES * WALK_RESPONSE_WINDOWS,
               first_idle
               ));
  end else begin
    tb_error($sformatf("%s: response %0d", name, resp));
  end

  reg_read(REG_TABLE_STATUS, status);
  if (status[TABLE_STATUS_ERROR] !== (resp === RESP_SLVERR))
    tb_error($sformatf("%s: TABLE_STATUS %08h after response %0d", name, status, resp));
  tb_note($sformatf(
          "%s: accepted %0d%s, response %0d at %0d (%0d windows after the first), idle slots%s",
          name,
          accepted,
          walking ? string'(" while walking") : string'(""),
          resp,
          answered,
          (answered - first) / longint'(PHASES),
          any_idle ? $sformatf(
              " from %0d", first_idle
          ) : " none"
          ));
endtask

task automatic walk_read_case(string name, table_e id, int unsigned row, int unsigned way,
                              int unsigned idle[$]);
  logic [1:0] resp;
  image_t held;
  image_t image;
  access_read_data(id, held);
  table_address(id, row, way);
  walk_access_case(name, COMMAND_READ, idle, resp);
  access_read_data(id, image);
  if (resp === RESP_SLVERR && image !== held)
    tb_error($sformatf("%s: a refused READ changed TABLE_DATA", name));
  if (resp === RESP_OKAY && !model.state_read_matches(image))
    tb_error($sformatf(
             "%s: READ returned %0h, which the row never held while it was open", name, image));
endtask

task automatic walk_write_case(string name, table_e id, int unsigned row, int unsigned way,
                               image_t image, int unsigned idle[$], output logic [1:0] resp);
  table_address(id, row, way);
  table_fill(image, table_width(id));
  walk_access_case(name, COMMAND_WRITE, idle, resp);
endtask

// A READ after the walk, with the feed at half load, must complete and return what was written
// or, after a refused WRITE, what the row held before it.
task automatic walk_read_back(string name, table_e id, int unsigned row, int unsigned way,
                              image_t expected);
  logic [1:0] resp;
  image_t image;
  table_address(id, row, way);
  walk_access_case(name, COMMAND_READ, '{2}, resp);
  access_read_data(id, image);
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: READ after the walk refused", name));
  else if (!model.state_read_matches(image))
    tb_error($sformatf(
             "%s: READ after the walk returned %0h, which the model never held", name, image));
  else if ((image & ((image_t'(1) << table_width(id)) - 1)) !== expected)
    tb_error($sformatf("%s: READ after the walk returned %0h, expected %0h", name, image, expected
             ));
endtask

// At sparse load every run of 16 windows holds two idle ones, so every READ must complete, even
// one that meets visits of the walk in the same windows.
task automatic walk_sparse_reads(string name, int unsigned count);
  logic [1:0] resp;
  image_t image;
  table_address(TABLE_ACCOUNT_STATE, WALK_TRADED_ACCOUNT);
  for (int unsigned attempt = 0; attempt < count; attempt++) begin
    walk_access_case(name, COMMAND_READ, walk_none_forced, resp);
    if (resp !== RESP_OKAY) begin
      tb_error($sformatf("%s: READ refused at sparse load", name));
      return;
    end
  end
  access_read_data(TABLE_ACCOUNT_STATE, image);
  if (!model.state_read_matches(image))
    tb_error($sformatf(
             "%s: READ returned %0h, which the row never held while it was open", name, image));
endtask

task automatic walk_end(string name, int unsigned first_cancel, int unsigned expected);
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (gate_cancels_seen - first_cancel != expected)
    tb_error($sformatf(
             "%s: %0d gate cancels, expected %0d", name, gate_cancels_seen - first_cancel, expected
             ));
  walker_check_order(name, first_cancel, 0);
endtask

// SETUP HELPERS
task automatic walk_find_way(table_e id, int unsigned row, int unsigned account,
                             logic [63:0] client_order_id, output int unsigned way);
  image_t image;
  logic [1:0] resp;
  order_entry_t entry;
  position_entry_t position;
  way = WAYS;
  for (int unsigned candidate = 0; candidate < WAYS; candidate++) begin
    table_read(id, row, image, resp, candidate);
    if (resp !== RESP_OKAY) continue;
    entry = image[ORDER_ENTRY_WIDTH-1:0];
    position = image[POSITION_ENTRY_WIDTH-1:0];
    if (id == TABLE_OPEN_ORDER && entry.valid && entry.client_order_id == client_order_id &&
        entry.account == 16'(account))
      way = candidate;
    if (id == TABLE_POSITION && position.valid && position.account == 16'(account)) way = candidate;
  end
  if (way == WAYS)
    tb_error($sformatf("table %0d row %0d: no entry of account %0d", id, row, account));
endtask

task automatic test_walk_access();
  logic [63:0] next_id = 64'd40000;
  logic [63:0] id;
  int unsigned pool_set[WALK_POOL_ORDERS];
  int unsigned pool_way;
  int unsigned position_set;
  int unsigned position_way;
  int unsigned quiet_set;
  int unsigned quiet_position_set;
  int unsigned first_cancel;
  longint unsigned stalls_before;
  longint unsigned walk_stalls;  // while the feed runs
  logic [1:0] resp;
  logic [1:0] state_resp;
  logic [1:0] position_resp;
  logic [1:0] order_resp;
  logic [31:0] status;
  account_state_t state;
  position_entry_t position;
  order_entry_t entry;
  image_t state_image;
  image_t position_image;
  image_t order_image;
  bit pool_uses_set[int unsigned];
  logic [63:0] extra_ids[$];
  int unsigned extra_accounts[WALK_EXTRA_WALKS] = '{6, 0};

  start_gate();
  start_of_day(8, 8, 4);
  model.start_history();

  // OPEN ORDERS
  // The traded account has a few orders of session 1 in sets 1 to 6, and the killed account
  // two orders in every set. Set 12 holds nothing else, and its way 3 takes a quiet entry later.
  quiet_set = 12;
  for (int unsigned index = 0; index < WALK_POOL_ORDERS; index++) begin
    pool_set[index] = index + 1;
    pool_uses_set[index+1] = 1'b1;
    walk_pool_id[index] = exposure_id_in_set(1, pool_set[index], next_id);
    next_id = walk_pool_id[index] + 1;
    void'(send_new(
        1, WALK_TRADED_ACCOUNT, 1, 1'b0, walk_pool_id[index], good_price(1), good_quantity(1, 100)
    ));
  end
  for (int unsigned set = 0; set < OPEN_SETS; set++) begin
    for (int unsigned copy = 0; copy < WALK_MARKS_PER_SET; copy++) begin
      id = exposure_id_in_set(copy * 2, set, next_id);
      next_id = id + 1;
      void'(send_new(
          copy * 2, WALK_KILLED_ACCOUNT, 3, copy[0], id, good_price(3), good_quantity(3, 1)
      ));
    end
  end
  wait_sources_idle();
  wait_cycles(60);
  if (pool_uses_set.exists(quiet_set)) tb_error("quiet set holds a traded order");

  position_set = int'(position_set_hash(16'(WALK_TRADED_ACCOUNT), 16'(1)));
  walk_find_way(TABLE_POSITION, position_set, WALK_TRADED_ACCOUNT, 0, position_way);
  walk_find_way(TABLE_OPEN_ORDER, pool_set[0], WALK_TRADED_ACCOUNT, walk_pool_id[0], pool_way);
  quiet_position_set = int'(position_set_hash(16'(WALK_QUIET_ACCOUNT), 16'(7)));
  if (quiet_position_set == position_set || quiet_position_set == int'(position_set_hash(
          16'(WALK_KILLED_ACCOUNT), 16'(3)
      )))
    tb_error("quiet position shares a set with traded positions");

  // FULL REPORT LOAD, THEN THE KILL
  // Every window carries a report before the kill, so the walk can only move in the windows that
  // the cases below leave idle.
  walk_load = WALK_FULL_LOAD;
  walk_feed_on = 1'b1;
  walk_feed();
  wait_cycles(20 * PHASES);
  stalls_before = report_stall_cycles;
  first_cancel  = u_scoreboard.gate_cancel_sets.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(WALK_KILLED_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8 * PHASES);

  // READS AT FULL LOAD
  walk_read_case("READ, no idle window", TABLE_ACCOUNT_STATE, WALK_TRADED_ACCOUNT, 0,
                 walk_none_forced);
  walk_read_case("READ, idle windows 2 and 10", TABLE_POSITION, position_set, position_way,
                 '{2, 10});
  walk_read_case("READ, idle windows 3 and 11", TABLE_OPEN_ORDER, pool_set[0], pool_way, '{3, 11});
  walk_read_case("READ, idle windows 2 and 3", TABLE_ACCOUNT_STATE, WALK_TRADED_ACCOUNT, 0,
                 '{2, 3});
  walk_read_case("READ, idle window 8", TABLE_POSITION, position_set, position_way, '{8});
  walk_read_case("READ, idle window 16", TABLE_OPEN_ORDER, pool_set[0], pool_way, '{16});
  walk_read_case("READ, idle window 17", TABLE_ACCOUNT_STATE, WALK_TRADED_ACCOUNT, 0, '{17});
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("walk ended at full report load");

  // WRITES AT FULL LOAD
  // Orders keep coming and are rejected while the gate is disabled. Each row written is one that
  // no order, report or visit touches.
  set_enable(1'b0);
  wait_cycles(2 * PHASES);
  state = '0;
  state.open_notional = 96'd4321;
  state.executed_notional = 96'd8765;
  state.bucket_level = 48'h1234;
  state_image = image_t'(state);
  walk_write_case("WRITE of account state, idle windows 2 and 10", TABLE_ACCOUNT_STATE,
                  WALK_QUIET_STATE_ROW, 0, state_image, '{2, 10}, state_resp);

  position = '0;
  position.valid = 1'b1;
  position.account = 16'(WALK_QUIET_ACCOUNT);
  position.instrument = 16'd7;
  position.net = -48'sd5;
  position.open_buy = 48'd9;
  position_image = image_t'(position);
  walk_write_case("WRITE of a position, no idle window", TABLE_POSITION, quiet_position_set, 3,
                  position_image, walk_none_forced, resp);
  if (resp !== RESP_SLVERR) tb_error("WRITE with every window busy was not refused");
  walk_write_case("WRITE of a position, idle window 5", TABLE_POSITION, quiet_position_set, 3,
                  position_image, '{5}, position_resp);

  entry = '0;
  entry.valid = 1'b1;
  entry.session = 5'd3;
  entry.client_order_id = exposure_id_in_set(3, quiet_set, next_id);
  next_id = entry.client_order_id + 1;
  entry.account = 16'(WALK_QUIET_ACCOUNT);
  entry.instrument = 16'd7;
  entry.acknowledged = 1'b1;
  entry.live.leaves = 32'd3;
  order_image = image_t'(entry);
  walk_write_case("WRITE of an open order, idle windows 2 and 12", TABLE_OPEN_ORDER, quiet_set, 3,
                  order_image, '{2, 12}, order_resp);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_WALKING]) tb_error("walk ended before the half-load cases");

  set_enable(1'b1);

  // READS AT HALF LOAD
  walk_load = WALK_HALF_LOAD;
  for (int unsigned round = 0; round < 2; round++) begin
    walk_read_case("READ at half load", TABLE_ACCOUNT_STATE, WALK_TRADED_ACCOUNT, 0,
                   walk_none_forced);
    walk_read_case("READ at half load", TABLE_POSITION, position_set, position_way,
                   walk_none_forced);
    walk_read_case("READ at half load", TABLE_OPEN_ORDER, pool_set[round], 0, walk_none_forced);
  end

  // END OF THE WALK AT SPARSE LOAD
  walk_load = WALK_SPARSE_LOAD;
  walk_sparse_reads("READ at the end of the walk", 1);
  walk_end("walk under table accesses", first_cancel, OPEN_SETS * WALK_MARKS_PER_SET);
  walk_stalls = report_stall_cycles - stalls_before;

  // MORE WALKS WITH READS AT SPARSE LOAD
  // Each walk kills one more account with one order in each of the upper eight sets. The orders
  // of the walk before are closed by cancel acks first, so that their ways are free again. The
  // acks are sent back to back and wait for their windows, so stalls count only while the feed
  // runs.
  for (int unsigned extra = 0; extra < WALK_EXTRA_WALKS; extra++) begin
    walk_feed_on = 1'b0;
    wait_sources_idle();
    foreach (extra_ids[index])
    void'(send_answer(
        REPORT_CANCEL_ACK, ORDER_CANCEL, 3, extra_accounts[extra-1], 6, extra_ids[index]
    ));
    extra_ids.delete();
    for (int unsigned set = OPEN_SETS / 2; set < OPEN_SETS; set++) begin
      id = exposure_id_in_set(3, set, next_id);
      next_id = id + 1;
      extra_ids.push_back(id);
      void'(send_new(3, extra_accounts[extra], 6, 1'b1, id, good_price(6), good_quantity(6, 1)));
    end
    wait_sources_idle();
    wait_cycles(40 * PHASES);
    walk_feed_on  = 1'b1;
    stalls_before = report_stall_cycles;
    first_cancel  = u_scoreboard.gate_cancel_sets.size();
    reg_write(REG_KILL_ACCOUNT_INDEX, 32'(extra_accounts[extra]));
    reg_write(REG_KILL_ACCOUNT, 32'd1);
    wait_cycles(8 * PHASES);
    walk_sparse_reads("READ during another walk", WALK_EXTRA_READS);
    walk_end("another walk", first_cancel, OPEN_SETS / 2);
    walk_stalls += report_stall_cycles - stalls_before;
  end

  if (walk_stalls != 0)
    tb_error($sformatf("report stream stalled for %0d cycles during the walks", walk_stalls));
  walk_check_reports("walk");
  walk_load = WALK_HALF_LOAD;

  // ACCESSES AFTER THE WALK
  if (state_resp !== RESP_OKAY) state_image = '0;
  walk_read_back("account state written during the walk", TABLE_ACCOUNT_STATE, WALK_QUIET_STATE_ROW,
                 0, state_image & ((image_t'(1) << ACCOUNT_STATE_WIDTH) - 1));
  if (position_resp !== RESP_OKAY) position_image = '0;
  walk_read_back("position written during the walk", TABLE_POSITION, quiet_position_set, 3,
                 position_image);
  if (order_resp !== RESP_OKAY) order_image = '0;
  walk_read_back("open order written during the walk", TABLE_OPEN_ORDER, quiet_set, 3, order_image);
  walk_read_case("READ of a marked entry after the walk", TABLE_OPEN_ORDER, quiet_set, 0, '{2});
  access_read_data(TABLE_OPEN_ORDER, order_image);
  entry = order_image[ORDER_ENTRY_WIDTH-1:0];
  if (!entry.valid || entry.account != 16'(WALK_KILLED_ACCOUNT) || !entry.cancel_requested ||
      !entry.cancel_pending)
    tb_error($sformatf(
             "entry of the killed account in set %0d not marked after the walk: %0h",
             quiet_set,
             order_image
             ));
  walk_check_reports("after the walk");

  tb_note($sformatf(
          "state-table commands during the walks: %0d completed, %0d refused",
          walk_completed,
          walk_refused
          ));

  walk_feed_on = 1'b0;
  drain();
  final_checks();
endtask
