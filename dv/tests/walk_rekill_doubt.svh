localparam int unsigned DOUBT_HELD_ACCOUNT = 2;
localparam int unsigned DOUBT_BEFORE_ACCOUNT = 4;
localparam int unsigned DOUBT_NEXT_ACCOUNT = 6;
localparam int unsigned DOUBT_CLEAR_ACCOUNT = 3;
localparam int unsigned DOUBT_HELD_SET = 5;
localparam int unsigned DOUBT_NEXT_SET = 9;
localparam int unsigned DOUBT_CLEAR_SET = 3;
localparam int unsigned DOUBT_LAP_ACCOUNT = 5;
localparam longint unsigned DOUBT_VISIT_LIMIT = 400;  // cycles

typedef struct {
  string name;
  int unsigned account;
  int unsigned set;
  bit visit_before;  // the walk's first visit marks the entry before the WRITE's slot
  bit rekill;  // the kill is cleared and set again before the WRITE is decided
  bit read_after;  // a READ follows the WRITE's response at once
  bit clear_after_mark;  // the kill is cleared once the lap's gate cancel waits on egress
  int unsigned cancels;
} doubt_round_t;

// Waits until a gate cancel is valid on the stalled egress port.
task automatic doubt_wait_cancel(string name);
  longint unsigned limit;
  bit cancel_waiting;
  cancel_waiting = 1'b0;
  limit = cycle + DOUBT_VISIT_LIMIT;
  while (!cancel_waiting && cycle < limit) begin
    @(posedge clk);
    cancel_waiting = m_egress_tvalid && m_egress_tuser[0];
  end
  if (!cancel_waiting) tb_error($sformatf("%s: no gate cancel reached egress", name));
endtask

task automatic doubt_kill(int unsigned account, bit kill);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(account));
  reg_write(REG_KILL_ACCOUNT, 32'(kill));
endtask

task automatic doubt_bounds(string name, string step, logic [63:0] id, int unsigned allowed,
                            int unsigned required);
  int unsigned model_allowed;
  int unsigned model_required;
  model.cancel_bounds(0, id, model_allowed, model_required);
  if (model_allowed != allowed || model_required != required)
    tb_error($sformatf(
             "%s: %s, the model allows %0d gate cancels of the entry and requires %0d, expected %0d and %0d",
             name,
             step,
             model_allowed,
             model_required,
             allowed,
             required
             ));
endtask

// Writes the entry back with both cancel flags clear while the report feed holds the walker. The
// slot is the second window after the command. With `read_after`, a READ of the same row is
// accepted right after the WRITE's response, before the model has judged the WRITE's slot, and
// takes the second window after that response.
task automatic doubt_write(doubt_round_t round, int unsigned way, image_t written);
  logic [1:0] resp;
  logic [1:0] read_resp;
  longint unsigned accepted;
  longint unsigned first;
  longint unsigned answered;
  longint unsigned read_accepted;
  table_address(TABLE_OPEN_ORDER, round.set, way);
  table_fill(written, ORDER_ENTRY_WIDTH);
  fork
    table_command(COMMAND_WRITE, resp);
    begin
      access_watch_accept(accepted);
      first = accepted + 1;
      while (phase_of(first) != 0) first++;
      walk_idle_window[walk_window_of(first)+1] = 1'b1;
      do @(posedge clk); while (!s_axil_bvalid);
      answered = cycle;
    end
  join
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: WRITE refused", round.name));
  if (!round.read_after) return;
  walk_idle_window[walk_window_of(answered)+2] = 1'b1;
  fork
    table_command(COMMAND_READ, read_resp);
    access_watch_accept(read_accepted);
  join
  walk_idle_window.delete(walk_window_of(answered) + 2);
  if (read_resp !== RESP_OKAY) tb_error($sformatf("%s: READ after the WRITE refused", round.name));
  if (read_accepted >= answered + PHASES)
    tb_error($sformatf(
             "%s: READ accepted at %0d, not within a window of the WRITE's response at %0d",
             round.name,
             read_accepted,
             answered
             ));
endtask

// The entry's first gate cancel after its WRITE tells whether a visit before the WRITE's slot
// marked the old row. The model must decide that from the slot and keep the entry's counts exact
// through a clear and a new kill that come before the decision.
task automatic doubt_round(doubt_round_t round, ref logic [63:0] next_id);
  logic [63:0] id;
  int unsigned way;
  int unsigned from;
  int unsigned decided;
  int unsigned waiting;
  int unsigned upper_sets[$];
  longint unsigned window;
  image_t written;
  logic [1:0] resp;

  id = exposure_id_in_set(0, round.set, next_id);
  next_id = id + 1;
  void'(send_new(0, round.account, 1, 1'b0, id, good_price(1), good_quantity(1, 1)));
  if (round.visit_before) begin
    upper_sets.push_back(round.set + 1);
    walker_open_in_sets(round.account, upper_sets, next_id);
  end
  wait_sources_idle();
  wait_cycles(60);
  walk_find_way(TABLE_OPEN_ORDER, round.set, round.account, id, way);
  table_read(TABLE_OPEN_ORDER, round.set, written, resp, way);
  set_enable(1'b0);
  remark_feed_on = 1'b1;
  wait_cycles(4 * PHASES);
  from = gate_cancels_seen;

  // KILL
  // The walk starts from idle at set 0, so its first visit is of the entry's set when that is 0.
  // Its gate cancel is held in the stalled skid buffer until the new kill is in force.
  if (round.visit_before) u_egress_sink.stall = 1'b1;
  doubt_kill(round.account, 1'b1);
  if (round.visit_before) begin
    window = walk_window_of(cycle) + 2;
    walk_idle_window[window] = 1'b1;
    doubt_wait_cancel(round.name);
    walk_idle_window.delete(window);
  end else begin
    wait_cycles(4 * PHASES);
  end

  // WRITE
  doubt_write(round, way, written);

  // LAP MARKS THE ENTRY, THEN CLEAR
  // The lap's gate cancel waits in the stalled skid buffer, so the model sees the clear first.
  if (round.clear_after_mark) begin
    u_egress_sink.stall = 1'b1;
    remark_feed_on = 1'b0;
    doubt_wait_cancel(round.name);
    reg_write(REG_KILL_ACCOUNT, 32'd0);
    wait_cycles(4 * PHASES);
    if (!model.mark_open(0, id)) tb_error($sformatf("%s: the clear left no open mark", round.name));
  end

  // CLEAR AND NEW KILL
  if (round.rekill) begin
    reg_write(REG_KILL_ACCOUNT, 32'd0);
    wait_cycles(4 * PHASES);
    if (!model.mark_open(0, id)) tb_error($sformatf("%s: the clear left no open mark", round.name));
    reg_write(REG_KILL_ACCOUNT, 32'd1);
    wait_cycles(4 * PHASES);
    if (model.mark_open(0, id))
      tb_error($sformatf("%s: the new kill left the mark open", round.name));
    doubt_bounds(round.name, "after the new kill", id, 2, 1);
  end

  // WALK TO ITS END
  u_egress_sink.stall = 1'b0;
  remark_feed_on = 1'b0;
  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (remark_cancels(0, id) != round.cancels)
    tb_error($sformatf(
             "%s: %0d gate cancels of the entry, expected %0d",
             round.name,
             remark_cancels(
                 0, id
             ),
             round.cancels
             ));
  doubt_bounds(round.name, "after the walk", id, round.cancels, round.cancels);
  model.write_decisions(decided, waiting);
  if (waiting != 0)
    tb_error($sformatf("%s: the model left %0d WRITEs undecided", round.name, waiting));
  tb_note($sformatf(
          "%s: %0d gate cancels in all, %0d of the entry",
          round.name,
          gate_cancels_seen - from,
          remark_cancels(
              0, id
          )
          ));
  doubt_kill(round.account, 1'b0);
  set_enable(1'b1);
endtask

// A walk from idle over an account with an entry in set 0 and one in the last set, with no
// traffic, visits set s in the s-th window that ends after the kill bit rises. A WRITE of the set 0
// entry back with both flags clear is accepted in the window after the last set's visit, which is
// idle, so its slot is the window after that. Only the WRITE's lap lets the walk return through set
// 0, and the model must count it from the slot, not from the acceptance window.
task automatic doubt_lap_round(ref logic [63:0] next_id);
  string name = "WRITE accepted after the last set's visit";
  logic [63:0] id;
  int unsigned way;
  int unsigned top_sets[$];
  longint unsigned accepted;
  longint unsigned risen;
  longint unsigned first_window;
  image_t written;
  logic [1:0] resp;

  id = exposure_id_in_set(0, 0, next_id);
  next_id = id + 1;
  void'(send_new(0, DOUBT_LAP_ACCOUNT, 1, 1'b0, id, good_price(1), good_quantity(1, 1)));
  top_sets.push_back(OPEN_SETS - 1);
  walker_open_in_sets(DOUBT_LAP_ACCOUNT, top_sets, next_id);
  wait_sources_idle();
  wait_cycles(60);
  walk_find_way(TABLE_OPEN_ORDER, 0, DOUBT_LAP_ACCOUNT, id, way);
  table_read(TABLE_OPEN_ORDER, 0, written, resp, way);
  set_enable(1'b0);
  table_address(TABLE_OPEN_ORDER, 0, way);
  table_fill(written, ORDER_ENTRY_WIDTH);

  // KILL, THEN WRITE AFTER THE LAST SET
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(DOUBT_LAP_ACCOUNT));
  u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, accepted);
  risen = accepted + 1;
  first_window = walk_window_of(risen);
  if (walk_window_start(first_window) + PHASES - 1 <= risen) first_window++;
  wait_until_cycle(walk_window_start(first_window + OPEN_SETS));
  fork
    table_command(COMMAND_WRITE, resp);
    access_watch_accept(accepted);
  join
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: WRITE refused", name));
  if (walk_window_of(accepted) != first_window + OPEN_SETS)
    tb_error($sformatf(
             "%s: WRITE accepted in window %0d, not in window %0d after the last set's visit",
             name,
             walk_window_of(
                 accepted
             ),
             first_window + OPEN_SETS
             ));

  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  if (remark_cancels(0, id) != 2)
    tb_error($sformatf("%s: %0d gate cancels of the entry, expected 2", name, remark_cancels(0, id)));
  doubt_bounds(name, "after the walk", id, 2, 2);
  doubt_kill(DOUBT_LAP_ACCOUNT, 1'b0);
  set_enable(1'b1);
endtask

task automatic test_walk_rekill_doubt();
  logic [63:0] next_id = 64'd90000;
  doubt_round_t rounds[4];
  rounds[0] = '{"held walker, new kill", DOUBT_HELD_ACCOUNT, DOUBT_HELD_SET, 1'b0, 1'b1, 1'b0,
                1'b0, 1};
  rounds[1] = '{"visit before the slot, new kill", DOUBT_BEFORE_ACCOUNT, 0, 1'b1, 1'b1, 1'b0,
                1'b0, 2};
  rounds[2] = '{"READ after the WRITE", DOUBT_NEXT_ACCOUNT, DOUBT_NEXT_SET, 1'b0, 1'b0, 1'b1,
                1'b0, 1};
  rounds[3] = '{"lap marks before a clear", DOUBT_CLEAR_ACCOUNT, DOUBT_CLEAR_SET, 1'b0, 1'b0,
                1'b0, 1'b1, 1};
  start_gate();
  start_of_day(8, 8, 4);
  remark_feed_on = 1'b0;
  remark_feed();
  foreach (rounds[index]) doubt_round(rounds[index], next_id);
  doubt_lap_round(next_id);
  drain();
  final_checks();
endtask
