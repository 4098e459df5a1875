localparam int unsigned PASSED_OTHER_ACCOUNT = 5;  // never killed
localparam int unsigned PASSED_OTHER_SET = 5;
localparam int unsigned PASSED_IDLE_WINDOWS = 4 * OPEN_SETS;  // from the WRITE's slot on
localparam int unsigned PASSED_FALL_SLACK = 20;  // cycles from the last visit's slot
localparam int unsigned PASSED_CLEAR_SESSION = 1;  // killed, then cleared after the WRITE
localparam int unsigned PASSED_CLEAR_ACCOUNT = 3;  // never killed
localparam int unsigned PASSED_KEPT_ACCOUNT = 7;  // killed until the walk ends
localparam int unsigned PASSED_CLEAR_SET = 4;
localparam int unsigned PASSED_KEPT_SETS[3] = '{6, 9, 15};
localparam int unsigned PASSED_CLEAR_DELAY = 2;  // kill bit falls from tw + 2

typedef struct {
  string name;
  int unsigned account;
  int unsigned subject_set;
  int unsigned filler_sets[$];
  int unsigned hold_set;  // highest filler set, whose gate cancel holds the walk
  bit visit_in_flight;  // a visit of the subject's set takes a slot just before the WRITE's
  int unsigned subject_cancels;
  int unsigned cancels;
  int unsigned wraps;
} passed_round_t;

function automatic passed_round_t passed_plan(
    string name, int unsigned account, int unsigned subject_set, int unsigned filler_sets[$],
    bit visit_in_flight, int unsigned subject_cancels, int unsigned cancels, int unsigned wraps);
  passed_round_t round;
  round.name = name;
  round.account = account;
  round.subject_set = subject_set;
  round.filler_sets = filler_sets;
  round.hold_set = filler_sets[$];
  round.visit_in_flight = visit_in_flight;
  round.subject_cancels = subject_cancels;
  round.cancels = cancels;
  round.wraps = wraps;
  return round;
endfunction

// Issues the WRITE set up in the table registers. The report feed holds every window before the
// command's slot, and the windows from the slot on are left idle for four laps of the table, so the
// walk after the slot meets no traffic. The slot is the second window after the command, and
// `slot_end` is its last cycle.
task automatic passed_write(string name, output longint unsigned slot_end);
  longint unsigned accepted;
  longint unsigned first;
  logic [1:0] resp;
  fork
    table_command(COMMAND_WRITE, resp);
    begin
      access_watch_accept(accepted);
      first = accepted + 1;
      while (phase_of(first) != 0) first++;
      for (int unsigned index = 1; index <= PASSED_IDLE_WINDOWS; index++)
      walk_idle_window[walk_window_of(first)+index] = 1'b1;
    end
  join
  if (resp !== RESP_OKAY) tb_error($sformatf("%s: WRITE refused", name));
  slot_end = first + 2 * PHASES - 1;
  wait_cycles(2 * PHASES);
  if (model.command_slots.size() == 0 || model.command_slots[$] != first + PHASES)
    tb_error($sformatf("%s: WRITE did not take the window from %0d", name, first + PHASES));
endtask

// A lap begun at the WRITE's slot visits every set in the windows after it. The walk ends only once
// the last of these visits has returned, five windows after its slot, so STATUS.walking reads 1
// through the fourth of those windows, and it reads 0 twenty cycles after that slot.
task automatic passed_check_walk(string name, longint unsigned slot_end, int unsigned first_cancel,
                                 rate_key_t subject);
  longint unsigned low = slot_end + PHASES * (OPEN_SETS + 4);
  longint unsigned bound = slot_end + PHASES * OPEN_SETS + PASSED_FALL_SLACK;
  longint unsigned fell_by = 0;
  longint unsigned subject_valid = 0;
  rate_poll_walk();
  foreach (rate_reads[index]) begin
    if (!rate_reads[index].walking && rate_reads[index].answered <= low)
      tb_error($sformatf(
               "%s: STATUS.walking read 0 at %0d, before the lap from the WRITE's slot at %0d can end",
               name,
               rate_reads[index].answered,
               slot_end
               ));
    if (rate_reads[index].walking && rate_reads[index].first >= bound)
      tb_error($sformatf(
               "%s: STATUS.walking read 1 by a read from %0d, past the slot %0d + 4 x %0d + 20",
               name,
               rate_reads[index].first,
               slot_end,
               OPEN_SETS
               ));
    if (!rate_reads[index].walking) fell_by = rate_reads[index].answered;
  end
  wait_cycles(2 * SKID_DEPTH);
  for (int unsigned index = first_cancel; index < rate_cancel_valid.size(); index++)
    if (rate_cancel_keys[index] == subject) subject_valid = rate_cancel_valid[index];
  if (subject_valid > bound)
    tb_error($sformatf(
             "%s: last gate cancel of the written entry valid at %0d, past the bound %0d",
             name,
             subject_valid,
             bound
             ));
  tb_note($sformatf(
          "%s: walk fell by slot + %0d, bound slot + %0d%s",
          name,
          fell_by > slot_end ? fell_by - slot_end : 0,
          bound - slot_end,
          subject_valid > slot_end ? $sformatf(
              ", written entry's cancel valid at slot + %0d", subject_valid - slot_end
          ) : ""
          ));
endtask

// The subject is an order of session 0 in its own set, written back with its flags as they were
// before the kill, both clear. Fillers of the same account in lower sets let the walk be held one
// set at a time.
task automatic passed_round(passed_round_t round, ref logic [63:0] next_id);
  logic [63:0] id;
  int unsigned way;
  int unsigned from;
  int unsigned first_cancel;
  longint unsigned slot_end;
  longint unsigned visit_window;
  image_t written;
  image_t image;
  order_entry_t entry;
  logic [1:0] resp;

  id = exposure_id_in_set(0, round.subject_set, next_id);
  next_id = id + 1;
  void'(send_new(0, round.account, 2, 1'b1, id, good_price(2), good_quantity(2, 1)));
  walker_open_in_sets(round.account, round.filler_sets, next_id);
  wait_sources_idle();
  wait_cycles(60);
  walk_find_way(TABLE_OPEN_ORDER, round.subject_set, round.account, id, way);
  table_read(TABLE_OPEN_ORDER, round.subject_set, written, resp, way);
  set_enable(1'b0);
  remark_feed_on = 1'b1;
  wait_cycles(4 * PHASES);

  // KILL AND HOLD
  from = u_scoreboard.gate_cancel_sets.size();
  first_cancel = rate_cancel_valid.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(round.account));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8 * PHASES);
  remark_until_set(round.name, from, round.hold_set);
  if (u_scoreboard.gate_cancel_sets[$] != round.hold_set)
    tb_error($sformatf(
             "%s: the last gate cancel before the WRITE is of set %0d, not %0d",
             round.name,
             u_scoreboard.gate_cancel_sets[$],
             round.hold_set
             ));

  // WRITE
  // A visit in flight takes the window in which the command is accepted, so its round comes
  // before the WRITE's and its result after.
  table_address(TABLE_OPEN_ORDER, round.subject_set, way);
  table_fill(written, ORDER_ENTRY_WIDTH);
  if (round.visit_in_flight) begin
    visit_window = walk_window_of(cycle) + 2;
    walk_idle_window[visit_window] = 1'b1;
    wait_until_cycle(walk_window_start(visit_window));
  end
  passed_write(round.name, slot_end);
  if (round.visit_in_flight && walk_window_of(slot_end) <= visit_window + 1)
    tb_error($sformatf("%s: WRITE's slot is not after the visit's window", round.name));
  passed_check_walk(round.name, slot_end, first_cancel, {SESSION_FIELD_WIDTH'(0), id});
  remark_feed_on = 1'b0;
  walk_idle_window.delete();

  // OUTCOME
  if (gate_cancels_seen - from != round.cancels)
    tb_error(
        $sformatf(
        "%s: %0d gate cancels, expected %0d", round.name, gate_cancels_seen - from, round.cancels));
  walker_check_order(round.name, from, round.wraps);
  if (remark_cancels(0, id) != round.subject_cancels)
    tb_error($sformatf(
             "%s: %0d gate cancels of the written entry, expected %0d",
             round.name,
             remark_cancels(
                 0, id
             ),
             round.subject_cancels
             ));
  table_read(TABLE_OPEN_ORDER, round.subject_set, image, resp, way);
  entry = image[ORDER_ENTRY_WIDTH-1:0];
  if (!entry.valid || entry.client_order_id != id || !entry.cancel_requested ||
      !entry.cancel_pending)
    tb_error($sformatf("%s: written entry not marked after the walk: %0h", round.name, image));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
endtask

// A WRITE with the entry's scope not killed marks nothing. With another account killed it starts a
// walk of one lap, and with no kill bit set it starts nothing.
task automatic passed_other(string name, bit killed, logic [63:0] id, int unsigned way,
                            image_t written);
  int unsigned from;
  int unsigned first_cancel;
  longint unsigned slot_end;
  logic [31:0] status;
  from = u_scoreboard.gate_cancel_sets.size();
  first_cancel = rate_cancel_valid.size();
  remark_feed_on = 1'b1;
  wait_cycles(4 * PHASES);
  table_address(TABLE_OPEN_ORDER, PASSED_OTHER_SET, way);
  table_fill(written, ORDER_ENTRY_WIDTH);
  passed_write(name, slot_end);
  if (killed) begin
    passed_check_walk(name, slot_end, first_cancel, {SESSION_FIELD_WIDTH'(0), id});
  end else begin
    reg_read(REG_STATUS, status);
    if (status[STATUS_WALKING])
      tb_error($sformatf("%s: a WRITE with no kill started a walk", name));
    wait_cycles(PHASES * OPEN_SETS);
    reg_read(REG_STATUS, status);
    if (status[STATUS_WALKING])
      tb_error($sformatf("%s: a WRITE with no kill started a walk", name));
  end
  remark_feed_on = 1'b0;
  walk_idle_window.delete();
  if (gate_cancels_seen != from)
    tb_error($sformatf("%s: %0d gate cancels", name, gate_cancels_seen - from));
endtask

// The subject is killed only through its session, and the account of the fillers stays killed. The
// walk has passed the subject's set at the WRITE, so the lap from the slot reaches it near its end,
// long after the session kill is cleared. That visit must leave the entry unmarked, while the
// fillers above the WRITE's lap start still get their gate cancels.
task automatic passed_clear(ref logic [63:0] next_id);
  string name = "session kill cleared after the WRITE";
  int unsigned kept_sets[$];
  logic [63:0] id;
  int unsigned way;
  int unsigned from;
  int unsigned first_cancel;
  longint unsigned slot_end;
  longint unsigned cleared;
  longint unsigned earliest_visit;
  longint unsigned last_kept_valid = 0;
  image_t written;
  image_t image;
  order_entry_t entry;
  logic [1:0] resp;

  id = exposure_id_in_set(PASSED_CLEAR_SESSION, PASSED_CLEAR_SET, next_id);
  next_id = id + 1;
  void'(send_new(
      PASSED_CLEAR_SESSION, PASSED_CLEAR_ACCOUNT, 2, 1'b1, id, good_price(2), good_quantity(2, 1)
  ));
  foreach (PASSED_KEPT_SETS[index]) kept_sets.push_back(PASSED_KEPT_SETS[index]);
  walker_open_in_sets(PASSED_KEPT_ACCOUNT, kept_sets, next_id);
  wait_sources_idle();
  wait_cycles(60);
  walk_find_way(TABLE_OPEN_ORDER, PASSED_CLEAR_SET, PASSED_CLEAR_ACCOUNT, id, way);
  table_read(TABLE_OPEN_ORDER, PASSED_CLEAR_SET, written, resp, way);
  set_enable(1'b0);
  remark_feed_on = 1'b1;
  wait_cycles(4 * PHASES);

  // KILL AND HOLD
  from = u_scoreboard.gate_cancel_sets.size();
  first_cancel = rate_cancel_valid.size();
  reg_write(REG_KILL_SESSION, 32'(1) << PASSED_CLEAR_SESSION);
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(PASSED_KEPT_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_cycles(8 * PHASES);
  remark_until_set(name, from, PASSED_KEPT_SETS[0]);
  if (u_scoreboard.gate_cancel_sets.size() - from != 2 || remark_cancels(
          PASSED_CLEAR_SESSION, id
      ) != 1)
    tb_error($sformatf(
             "%s: %0d gate cancels before the WRITE, %0d of the subject, expected 2 and 1",
             name,
             u_scoreboard.gate_cancel_sets.size() - from,
             remark_cancels(
                 PASSED_CLEAR_SESSION, id
             )
             ));

  // WRITE, THEN SESSION CLEAR
  // The lap begins above the last held set, so the subject's set is among its last visits.
  table_address(TABLE_OPEN_ORDER, PASSED_CLEAR_SET, way);
  table_fill(written, ORDER_ENTRY_WIDTH);
  passed_write(name, slot_end);
  u_axil.write(REG_KILL_SESSION, 32'd0, resp, cleared);
  earliest_visit = slot_end + PHASES * (OPEN_SETS - PASSED_KEPT_SETS[0] + PASSED_CLEAR_SET);
  if (cleared + PASSED_CLEAR_DELAY >= earliest_visit)
    tb_error($sformatf(
             "%s: session clear at %0d is not before the earliest visit of set %0d at %0d",
             name,
             cleared,
             PASSED_CLEAR_SET,
             earliest_visit
             ));
  passed_check_walk(name, slot_end, first_cancel, {SESSION_FIELD_WIDTH'(PASSED_CLEAR_SESSION), id});
  remark_feed_on = 1'b0;
  walk_idle_window.delete();

  // OUTCOME
  if (gate_cancels_seen - from != $size(PASSED_KEPT_SETS) + 1)
    tb_error($sformatf(
             "%s: %0d gate cancels, expected %0d",
             name,
             gate_cancels_seen - from,
             $size(
                 PASSED_KEPT_SETS
             ) + 1
             ));
  walker_check_order(name, from, 0);
  if (remark_cancels(PASSED_CLEAR_SESSION, id) != 1)
    tb_error($sformatf(
             "%s: %0d gate cancels of the written entry, expected the one before the WRITE",
             name,
             remark_cancels(
                 PASSED_CLEAR_SESSION, id
             )
             ));
  for (int unsigned index = first_cancel; index < rate_cancel_valid.size(); index++)
    if (rate_cancel_keys[index][COID_WIDTH+:SESSION_FIELD_WIDTH] != PASSED_CLEAR_SESSION ||
        rate_cancel_keys[index][COID_WIDTH-1:0] != id)
      last_kept_valid = rate_cancel_valid[index];
  table_read(TABLE_OPEN_ORDER, PASSED_CLEAR_SET, image, resp, way);
  entry = image[ORDER_ENTRY_WIDTH-1:0];
  if (!entry.valid || entry.client_order_id != id || entry.cancel_requested || entry.cancel_pending)
    tb_error($sformatf("%s: written entry marked after the session clear: %0h", name, image));
  tb_note($sformatf(
          "%s: clear accepted at slot + %0d, earliest visit of set %0d at slot + %0d, last filler cancel valid at slot + %0d",
          name,
          cleared - slot_end,
          PASSED_CLEAR_SET,
          earliest_visit - slot_end,
          last_kept_valid > slot_end ? last_kept_valid - slot_end : 0
          ));
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(PASSED_KEPT_ACCOUNT));
  reg_write(REG_KILL_ACCOUNT, 32'd0);
endtask

task automatic test_walk_write_passed();
  logic [63:0] next_id = 64'd95000;
  logic [63:0] other_id;
  int unsigned other_way;
  image_t other_image;
  logic [1:0] resp;
  passed_round_t rounds[3];

  rounds[0] = passed_plan("WRITE before the visit of its set", 1, 3, '{0, 1, 2}, 1'b0, 1, 4, 0);
  rounds[1] =
      passed_plan("WRITE with the visit of its set in flight", 2, 3, '{0, 1, 2}, 1'b1, 2, 5, 0);
  rounds[2] = passed_plan("WRITE after the walk has passed its set", 4, 1, '{2}, 1'b0, 2, 3, 1);

  start_gate();
  start_of_day(8, 8, 4);
  rate_watch_egress();
  remark_feed_on = 1'b0;
  remark_feed();

  other_id = exposure_id_in_set(0, PASSED_OTHER_SET, next_id);
  next_id  = other_id + 1;
  void'(send_new(0, PASSED_OTHER_ACCOUNT, 3, 1'b0, other_id, good_price(3), good_quantity(3, 1)));
  wait_sources_idle();
  wait_cycles(60);
  walk_find_way(TABLE_OPEN_ORDER, PASSED_OTHER_SET, PASSED_OTHER_ACCOUNT, other_id, other_way);
  table_read(TABLE_OPEN_ORDER, PASSED_OTHER_SET, other_image, resp, other_way);
  set_enable(1'b0);

  foreach (rounds[index]) begin
    set_enable(1'b1);
    passed_round(rounds[index], next_id);
  end

  // ENTRY OUTSIDE THE KILLED SCOPES
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(rounds[2].account));
  reg_write(REG_KILL_ACCOUNT, 32'd1);
  wait_status_clear(STATUS_WALKING);
  passed_other("WRITE of an entry of an account not killed", 1'b1, other_id, other_way,
               other_image);
  reg_write(REG_KILL_ACCOUNT, 32'd0);
  wait_cycles(4 * PHASES);
  passed_other("WRITE with no kill bit set", 1'b0, other_id, other_way, other_image);

  // KILL CLEARED AFTER THE WRITE
  set_enable(1'b1);
  passed_clear(next_id);

  set_enable(1'b1);
  drain();
  final_checks();
endtask
