localparam int unsigned DROP_KILLED_ACCOUNT = 2;
localparam int unsigned DROP_OTHER_ACCOUNT = 3;
localparam int unsigned DROP_REWIND_SET = 4;  // two killed entries, so its first visit rewinds
localparam int unsigned DROP_BUSY_SET = 5;  // one killed entry, and the orders of the case
localparam int unsigned DROP_KILL_PHASE = 1;

typedef struct {
  string name;
  bit report;  // a fill of the busy set's killed entry in the window after the rewinding visit
  int unsigned report_phase;
  int unsigned first_order_phase;  // of the window before the dropped visit's
  int unsigned second_order_phase;  // of the dropped visit's own window
} drop_case_t;

task automatic drop_place(string name, string what, int tag, longint unsigned planned,
                          bit report = 1'b0);
  longint unsigned taken;
  if (report) u_report_source.wait_taken(tag, taken);
  else wait_taken(tag, taken);
  if (taken != planned)
    tb_error($sformatf("%s: %s taken at %0d, planned for %0d", name, what, taken, planned));
endtask

// The first visit of the rewind set marks one of its two entries, and its result drops every visit
// launched after it. With no report, the visit of the busy set goes in the next window and is
// dropped from phase 2 of its round. With a report in that window, the visit goes one window later,
// and its merge meets the round of the report. Either way an order of the busy set shares the
// dropped visit's round and another the round before it. The entries must leave in set and way
// order, one gate cancel each, and the revisits must mark the rest.
task automatic drop_case(drop_case_t trial, ref logic [63:0] next_id);
  logic [63:0] first_id;
  logic [63:0] second_id;
  logic [63:0] busy_id;
  logic [63:0] before_id;
  logic [63:0] same_id;
  rate_key_t expected[$];
  longint unsigned tw_plan;
  longint unsigned tw;
  longint unsigned first_slot;
  longint unsigned rewind_slot;
  longint unsigned dropped_window;
  longint unsigned report_at;
  longint unsigned before_at;
  longint unsigned same_at;
  logic [1:0] resp;
  int unsigned from;
  int report_tag;
  int before_tag;
  int same_tag;

  // ENTRIES
  first_id  = exposure_id_in_set(0, DROP_REWIND_SET, next_id);
  second_id = exposure_id_in_set(2, DROP_REWIND_SET, first_id + 1);
  busy_id   = exposure_id_in_set(1, DROP_BUSY_SET, second_id + 1);
  before_id = exposure_id_in_set(3, DROP_BUSY_SET, busy_id + 1);
  same_id   = exposure_id_in_set(0, DROP_BUSY_SET, before_id + 1);
  next_id   = same_id + 1;
  void'(send_new(0, DROP_KILLED_ACCOUNT, 1, 1'b0, first_id, good_price(1), good_quantity(1, 1)));
  void'(send_new(2, DROP_KILLED_ACCOUNT, 2, 1'b1, second_id, good_price(2), good_quantity(2, 1)));
  void'(send_new(1, DROP_KILLED_ACCOUNT, 3, 1'b0, busy_id, good_price(3), good_quantity(3, 3)));
  wait_sources_idle();
  wait_cycles(60);
  expected.delete();
  expected.push_back({8'd0, first_id});
  expected.push_back({8'd2, second_id});
  expected.push_back({8'd1, busy_id});
  from = rate_cancel_keys.size();

  // TIMELINE
  // A walk from idle visits set k in the k-th window that ends after the kill bit rises.
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(DROP_KILLED_ACCOUNT));
  @(posedge clk);
  tw_plan = cycle + 12;
  while (phase_of(tw_plan) != DROP_KILL_PHASE) tw_plan++;
  first_slot = rate_window_end_after(tw_plan + 1);
  rewind_slot = first_slot + PHASES * DROP_REWIND_SET;
  dropped_window = trial.report ? rewind_slot + PHASES + 1 : rewind_slot + 1;
  report_at = rewind_slot + 1 + trial.report_phase;
  before_at = dropped_window - PHASES + trial.first_order_phase;
  same_at = dropped_window + trial.second_order_phase;

  if (trial.report)
    report_tag = send_fill(
        1,
        DROP_KILLED_ACCOUNT,
        3,
        busy_id,
        good_price(
            3
        ),
        good_quantity(
            3, 1
        ),
        1'b0,
        ORDER_NEW,
        ANY_PHASE,
        report_at
    );
  before_tag = send_new(
      3,
      DROP_OTHER_ACCOUNT,
      4,
      1'b1,
      before_id,
      good_price(
          4
      ),
      good_quantity(
          4, 1
      ),
      ANY_PHASE,
      before_at
  );
  same_tag = send_new(
      0,
      DROP_OTHER_ACCOUNT,
      5,
      1'b0,
      same_id,
      good_price(
          5
      ),
      good_quantity(
          5, 1
      ),
      ANY_PHASE,
      same_at
  );

  wait_until_cycle(tw_plan - kill_write_latency);
  u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, tw);
  if (tw != tw_plan)
    tb_error($sformatf("%s: kill accepted at %0d, planned %0d", trial.name, tw, tw_plan));
  if (trial.report) drop_place(trial.name, "fill", report_tag, report_at, 1'b1);
  drop_place(trial.name, "order of the round before", before_tag, before_at);
  drop_place(trial.name, "order of the dropped visit's round", same_tag, same_at);

  wait_status_clear(STATUS_WALKING);
  wait_cycles(2 * SKID_DEPTH);
  rate_check_cancels(trial.name, from, expected);
  tb_note($sformatf(
          "walk_dropped_visit: %s, rewind set visited at cycle %0d, dropped visit of set %0d in the window from %0d, %0d gate cancels",
          trial.name,
          rewind_slot,
          DROP_BUSY_SET,
          dropped_window,
          rate_cancel_keys.size() - from
          ));

  // CLOSE THE ENTRIES
  rate_clear_account(DROP_KILLED_ACCOUNT);
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 0, DROP_KILLED_ACCOUNT, 1, first_id));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 2, DROP_KILLED_ACCOUNT, 2, second_id));
  void'(send_answer(REPORT_CANCEL_ACK, ORDER_CANCEL, 1, DROP_KILLED_ACCOUNT, 3, busy_id));
  void'(send_answer(REPORT_UNSOLICITED, ORDER_NEW, 3, DROP_OTHER_ACCOUNT, 4, before_id));
  void'(send_answer(REPORT_UNSOLICITED, ORDER_NEW, 0, DROP_OTHER_ACCOUNT, 5, same_id));
  wait_sources_idle();
  wait_cycles(60);
endtask

task automatic test_walk_dropped_visit();
  drop_case_t cases[$] = '{
      '{"dropped from phase 2, orders at phase 0", 1'b0, 0, 0, 0},
      '{"dropped from phase 2, orders at phase 3", 1'b0, 0, 3, 3},
      '{"report first, orders at phases 1 and 0", 1'b1, 0, 1, 0},
      '{"order first, orders at phases 0 and 3", 1'b1, 2, 0, 3},
      '{"report and order in one cycle", 1'b1, 1, 1, 2}
  };
  logic [63:0] next_id = 64'd110000;

  rate_watch_egress();
  start_gate();
  start_of_day(8, 8, 4);
  kill_measure_write_latency();

  foreach (cases[index]) drop_case(cases[index], next_id);

  drain();
  final_checks();
endtask
