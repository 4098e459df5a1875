module erd_kill_walker_formal_chk
  import erd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic   [          PHASES-1:0] phase_one_hot_q,
    input logic                          kill_walker_rise,
    input logic                          kill_walker_any_q,
    input logic                          report_slot_free,
    input logic                          regs_ingress_access_valid,
    input logic                          otable_write_taken,
    input visit_t                        kill_ingress_visit,
    input logic                          kill_otable_visit_generation_q,
    input logic                          otable_kill_visit_valid_l5,
    input logic                          otable_kill_visit_mark_l5,
    input logic   [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input logic                          otable_kill_rewalk_l5,
    input logic                          kill_ingress_cancel_valid,
    input logic                          ingress_kill_cancel_ready,
    input logic                          kill_regs_walking_q
);

  // A visit taken at the end of window V returns at phase 1 of window V + 5.
  localparam int VISIT_LATENCY = 4 * PHASES + 2;
  localparam int WALK_TAIL = 20;

  // A WRITE taken this many cycles before a walk starts may still reach the table after the
  // walk's first visits.
  localparam int WRITE_REACH = 8 * PHASES;

  logic window_end;
  logic result_phase;
  logic restart;
  logic start;
  logic idle_window;
  logic [63:0] cycle_q;

  assign window_end = phase_one_hot_q[PHASES-1];
  assign result_phase = phase_one_hot_q[1];
  assign restart = kill_walker_rise
      || (((result_phase && otable_kill_rewalk_l5) || otable_write_taken) && kill_walker_any_q);
  assign start = restart && !kill_regs_walking_q;
  assign idle_window = report_slot_free && !regs_ingress_access_valid;

  // VISITED SETS
  logic [VISIT_LATENCY-1:0][OPEN_SET_WIDTH-1:0] taken_set_q;
  logic [VISIT_LATENCY-1:0] taken_generation_q;
  logic [OPEN_SET_WIDTH-1:0] result_set;
  logic result_live;

  assign result_set = taken_set_q[VISIT_LATENCY-1];
  assign result_live = result_phase && otable_kill_visit_valid_l5
      && taken_generation_q[VISIT_LATENCY-1] == kill_otable_visit_generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_set_q        <= '0;
      taken_generation_q <= '0;
    end else begin
      taken_set_q        <= {taken_set_q[VISIT_LATENCY-2:0], kill_ingress_visit.set};
      taken_generation_q <= {taken_generation_q[VISIT_LATENCY-2:0], kill_ingress_visit.generation};
    end
  end

  // WALK
  // A walk is checked when it started from idle and saw no new kill, no cancel reject, no WRITE
  // of an open-order entry and no gate cancel held back by egress.
  logic tracking_q;
  logic spoiled_q;
  logic [63:0] last_write_q;
  logic [OPEN_SETS-1:0] first_seen_q;
  logic [OPEN_SETS-1:0][VISIT_LEFT_WIDTH-1:0] markable_q;
  int unsigned budget_q;
  int unsigned idle_count_q;
  longint unsigned idle_end_q[$];

  function automatic int unsigned set_cost(logic [VISIT_LEFT_WIDTH-1:0] found);
    return found >= VISIT_LEFT_WIDTH'(2) ? int'(found) + 4 : 1;
  endfunction

  // The first live visit of a set found at least its own mark and what it left.
  logic [VISIT_LEFT_WIDTH-1:0] first_found;

  assign first_found = otable_kill_visit_left_l5
      + VISIT_LEFT_WIDTH'(otable_kill_visit_mark_l5 || otable_kill_visit_left_l5 != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= '0;
      last_write_q <= '0;
      tracking_q   <= 1'b0;
      spoiled_q    <= 1'b0;
      first_seen_q <= '0;
      markable_q   <= '0;
      budget_q     <= 0;
      idle_count_q <= 0;
      idle_end_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      if (otable_write_taken) last_write_q <= cycle_q;
      if (start) begin
        tracking_q   <= 1'b1;
        spoiled_q    <= last_write_q != '0 && cycle_q - last_write_q < 64'(WRITE_REACH);
        first_seen_q <= '0;
        budget_q     <= 0;
        idle_count_q <= 0;
        idle_end_q.delete();
      end else if (tracking_q) begin
        tracking_q <= kill_regs_walking_q;
        if (restart || otable_write_taken || (kill_ingress_cancel_valid && !ingress_kill_cancel_ready))
          spoiled_q <= 1'b1;
        if (window_end && idle_window) begin
          idle_count_q <= idle_count_q + 1;
          idle_end_q.push_back(cycle_q);
        end
        if (result_live) begin
          markable_q[result_set] <= otable_kill_visit_left_l5;
          if (!first_seen_q[result_set]) begin
            first_seen_q[result_set] <= 1'b1;
            budget_q <= budget_q + set_cost(first_found);
          end
        end
      end
    end
  end

  // The walk must end by 20 cycles after the idle window that exhausts its budget. Sets that
  // never saw a live visit count one visit each.
  logic walk_end;
  logic walk_checked;
  longint unsigned walk_deadline;
  int unsigned walk_budget;

  assign walk_end = tracking_q && !start && !kill_regs_walking_q;
  assign walk_checked = walk_end && !spoiled_q;

  always_comb begin
    walk_budget = budget_q;
    for (int set = 0; set < OPEN_SETS; set++) begin
      if (!first_seen_q[set]) walk_budget = walk_budget + 1;
    end
    walk_deadline = '1;
    if (walk_budget <= idle_count_q) walk_deadline = idle_end_q[walk_budget-1] + 64'(WALK_TAIL);
  end

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  walk_windows_a :
  assert property (@(posedge clk) disable iff (!rst_n) walk_checked |-> cycle_q <= walk_deadline);

  walk_checked_c :
  cover property (@(posedge clk) disable iff (!rst_n) walk_checked);

  // ASSUMPTIONS OF THE PROOF
  // Within a checked walk a later live visit of a set finds fewer markable entries than the last
  // one left, unless none were left.
  logic markable_known;
  logic [VISIT_LEFT_WIDTH-1:0] markable_before;

  assign markable_known  = tracking_q && !spoiled_q && !start && first_seen_q[result_set];
  assign markable_before = markable_q[result_set];

  live_mark_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_live && markable_known && otable_kill_visit_mark_l5 |-> markable_before != '0);
  live_left_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_live && markable_known |-> otable_kill_visit_left_l5 <= markable_before
      && (markable_before == '0 || otable_kill_visit_left_l5 < markable_before));

  // verilator lint_on SYNCASYNCNET

endmodule
