localparam int unsigned STARVED_ACCOUNT = 3;
localparam int unsigned STARVED_OTHER_ACCOUNT = 5;  // named only by the unknown reports
localparam int unsigned STARVED_WINDOWS = 100;  // windows with a report after the kill
localparam int unsigned STARVED_POLL_CYCLES = 8;
localparam int unsigned STARVED_FALL_SLACK = 20;

bit starved_feed_on;
int unsigned starved_phase_offset;
longint unsigned starved_due[int];  // by report tag

// An unknown report in every window while the feed is on, at phase 0, 1, 2 and 3 in turn from a
// random start. Each is pushed in the last cycle of the window before its own.
task automatic starved_feed();
  fork
    forever begin
      longint unsigned window;
      longint unsigned at;
      wait_phase(PHASES - 1);
      if (!starved_feed_on) continue;
      window = walk_window_of(cycle + 1) + 1;
      at = walk_window_start(window) + (window + longint'(starved_phase_offset)) % longint'(PHASES);
      starved_due[send_answer(
          REPORT_ACK,
          ORDER_NEW,
          1,
          STARVED_OTHER_ACCOUNT,
          1,
          64'hfeed_0000+64'(window),
          0,
          0,
          ANY_PHASE,
          at
      )] = at;
    end
  join_none
endtask

// Every report was taken at its due cycle, and every window from the one holding `from` to the
// last one fed held a report. Returns the last cycle of that last window.
task automatic starved_check_feed(longint unsigned from, output longint unsigned last_end);
  bit busy[longint unsigned];
  longint unsigned last_window;
  last_window = 0;
  foreach (starved_due[tag]) begin
    if (u_report_source.taken_cycle[tag] != starved_due[tag])
      tb_error($sformatf(
               "report due at %0d taken at %0d", starved_due[tag], u_report_source.taken_cycle[tag]
               ));
    busy[walk_window_of(starved_due[tag])] = 1'b1;
    if (walk_window_of(starved_due[tag]) > last_window)
      last_window = walk_window_of(starved_due[tag]);
  end
  for (longint unsigned window = walk_window_of(from); window <= last_window; window++)
    if (!busy.exists(window))
      tb_error($sformatf("window from %0d had no report", walk_window_start(window)));
  last_end = walk_window_start(last_window) + longint'(PHASES - 1);
endtask

task automatic test_walk_report_starved();
  int unsigned sets[5] = '{1, 4, 6, 9, 13};
  logic [63:0] next_id = 64'd70000;
  logic [63:0] id;
  rate_key_t expected[$];
  int unsigned first_cancel;
  int unsigned reads;
  longint unsigned tw;
  longint unsigned tr;
  longint unsigned tq;
  longint unsigned bound;
  longint unsigned fell_by;
  longint unsigned last_high;
  logic [31:0] status;
  logic [1:0] resp;

  rate_watch_egress();
  start_gate();
  start_of_day(8, 8, 4);

  // OPEN ORDERS OF THE ACCOUNT
  // One entry in each of five sets, so the walk from idle takes one visit per set.
  foreach (sets[index]) begin
    id = exposure_id_in_set(index % 4, sets[index], next_id);
    next_id = id + 1;
    void'(send_new(
        index % 4,
        STARVED_ACCOUNT,
        index % 6,
        index[0],
        id,
        good_price(
            index % 6
        ),
        good_quantity(
            index % 6, 1)
    ));
    expected.push_back({8'(index % 4), id});
  end
  wait_sources_idle();
  wait_cycles(60);

  // KILL WITH A REPORT IN EVERY WINDOW
  starved_phase_offset = $urandom_range(PHASES - 1);
  starved_feed_on = 1'b1;
  starved_feed();
  wait_cycles(4 * PHASES + $urandom_range(PHASES - 1));
  first_cancel = rate_cancel_valid.size();
  reg_write(REG_KILL_ACCOUNT_INDEX, 32'(STARVED_ACCOUNT));
  @(posedge clk);
  u_axil.write(REG_KILL_ACCOUNT, 32'd1, resp, tw);
  tr = tw + 1;
  reads = 0;
  while (cycle < tr + PHASES * STARVED_WINDOWS) begin
    reg_read(REG_STATUS, status);
    reads++;
    if (!status[STATUS_WALKING])
      tb_error($sformatf("STATUS.walking read 0 at %0d with a report in every window", cycle));
    wait_cycles(STARVED_POLL_CYCLES);
  end
  if (rate_cancel_valid.size() != first_cancel)
    tb_error($sformatf(
             "%0d gate cancels with a report in every window, the first at %0d",
             rate_cancel_valid.size() - first_cancel,
             rate_cancel_valid[first_cancel]
             ));

  // REPORTS STOPPED
  // The walk then runs as one started from idle, counted from the end of the last busy window.
  starved_feed_on = 1'b0;
  wait_cycles(2 * PHASES);
  u_report_source.wait_idle();
  starved_check_feed(tr, tq);
  rate_poll_walk();
  bound = tq + longint'(PHASES * OPEN_SETS + STARVED_FALL_SLACK);
  fell_by = 0;
  last_high = tq;
  foreach (rate_reads[index]) begin
    if (rate_reads[index].walking && rate_reads[index].first > last_high)
      last_high = rate_reads[index].first;
    if (rate_reads[index].walking && rate_reads[index].first >= bound)
      tb_error($sformatf(
               "STATUS.walking read 1 by a read from cycle %0d, past tq + 4V + 20 = %0d (tq %0d, V %0d)",
               rate_reads[index].first,
               bound,
               tq,
               OPEN_SETS
               ));
    if (!rate_reads[index].walking) fell_by = rate_reads[index].answered;
  end
  if (fell_by == 0) tb_error("no STATUS read showed the walk ended");
  wait_cycles(2 * SKID_DEPTH);
  for (int unsigned index = first_cancel; index < rate_cancel_valid.size(); index++)
    if (rate_cancel_valid[index] <= tq)
      tb_error($sformatf(
               "gate cancel valid at %0d, before the reports stopped at %0d",
               rate_cancel_valid[index],
               tq
               ));
  rate_check_cancels("after the reports stopped", first_cancel, expected);
  tb_note($sformatf(
          "walk_report_starved: kill at tr %0d, reports in every window for %0d windows (%0d STATUS reads showed a walk), last busy window ended at tq = tr + %0d, STATUS.walking read 1 from tq + %0d and 0 by tq + %0d against tq + 4V + 20 = tq + %0d",
          tr,
          walk_window_of(
              tq
          ) - walk_window_of(
              tr
          ) + 1,
          reads,
          tq - tr,
          last_high - tq,
          fell_by - tq,
          bound - tq
          ));

  drain(100);
  final_checks();
endtask
