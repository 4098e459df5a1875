module erd_kill_walker_prop
  import erd_pkg::*;
#(
    localparam int LEFT_WIDTH = VISIT_LEFT_WIDTH
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  kill_walker_rise,
    input logic                                  kill_walker_any_q,
    input logic                                  ingress_open_rise,
    input logic                                  report_slot_free,
    input logic                                  kill_walker_write_taken,
    input logic                                  otable_kill_visit_mark_l5,
    input logic [LEFT_WIDTH-1:0]                 otable_kill_visit_left_l5,
    input logic                                  otable_kill_rewalk_l5,
    input logic                                  ingress_kill_cancel_ready,
    input logic [ OPEN_SETS-1:0][LEFT_WIDTH-1:0] markable_pick
);

  // A set costs one visit, and one whose first visit finds k >= 2 markable entries k + 3 more.
  localparam int BUDGET_WIDTH = $clog2(OPEN_SETS * (WAYS + 4) + 1);
  localparam int WALK_TAIL = 20;
  localparam int TAIL_WIDTH = $clog2(WALK_TAIL + 1);
  localparam int RESULT_WINDOWS = 5;
  localparam int CREDIT_COUNT_WIDTH = $clog2(CANCEL_QUEUE_DEPTH) + 1;

  // RESET AND PHASE
  logic checking;
  logic [PHASES-1:0] phase_q;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  (phase_q)
  );

  // PHASE
  logic window_end;
  logic result_phase;

  assign window_end   = phase_q[PHASES-1];
  assign result_phase = phase_q[1];

  // UNIT
  logic         kill_ingress_visit_valid_q;
  visit_t       kill_ingress_visit_q;
  logic         kill_walker_visit_taken;
  logic         kill_otable_visit_generation_q;
  logic         otable_kill_visit_valid_l5;
  logic         kill_ingress_cancel_valid;
  order_beat0_t kill_ingress_cancel_record;
  logic         kill_regs_walking_q;

  erd_kill_walker u_kill_walker (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .kill_walker_rise              (kill_walker_rise),
      .kill_walker_any_q             (kill_walker_any_q),
      .kill_ingress_visit_valid_q    (kill_ingress_visit_valid_q),
      .kill_ingress_visit_q          (kill_ingress_visit_q),
      .kill_walker_visit_taken       (kill_walker_visit_taken),
      .kill_walker_write_taken       (kill_walker_write_taken),
      .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
      .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
      .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
      .otable_kill_visit_entry_l5    (order_entry_t'('0)),
      .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
      .otable_kill_rewalk_l5         (otable_kill_rewalk_l5),
      .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
      .kill_ingress_cancel_record    (kill_ingress_cancel_record),
      .ingress_kill_cancel_ready     (ingress_kill_cancel_ready),
      .kill_regs_walking_q           (kill_regs_walking_q)
  );

  // INGRESS
  // Init owns the slots until the streams open, and then a visit takes the report slot of any
  // window with no report and no table command. An open-order WRITE takes a slot that is then not
  // free for a visit.
  logic ingress_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ingress_open_q <= 1'b0;
    else if (ingress_open_rise) ingress_open_q <= 1'b1;
  end

  assign kill_walker_visit_taken = window_end && ingress_open_q && report_slot_free
      && kill_ingress_visit_valid_q;

  always_comb begin
    if (kill_walker_write_taken) begin
      write_slot_m : assume (window_end && ingress_open_q && !report_slot_free);
    end
  end

  // Egress is ready and no client record is in the way, so a gate cancel leaves the queue at once.
  always_comb begin
    if (kill_ingress_cancel_valid) cancel_taken_m : assume (ingress_kill_cancel_ready);
  end

  // NO REARM
  // No new kill, no cancel reject and no open-order WRITE rearm while the walk runs, so every walk
  // starts from idle.
  logic restart;

  assign restart = kill_walker_rise
      || (((result_phase && otable_kill_rewalk_l5) || kill_walker_write_taken) && kill_walker_any_q);

  always_comb begin
    if (kill_regs_walking_q) no_rearm_m : assume (!restart);
  end

  // VISITS IN FLIGHT
  // A visit taken at the end of window V returns at phase 1 of window V + 5.
  typedef struct packed {
    logic taken;
    logic revisit;
    logic last;
    logic generation;
    logic [OPEN_SET_WIDTH-1:0] set;
  } launch_t;

  launch_t [RESULT_WINDOWS-1:0] launch_q;
  launch_t launch;
  launch_t result;
  logic result_live;

  assign launch.taken = kill_walker_visit_taken;
  assign launch.revisit = u_kill_walker.revisiting;
  assign launch.last = u_kill_walker.flight_push.last;
  assign launch.generation = kill_ingress_visit_q.generation;
  assign launch.set = kill_ingress_visit_q.set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) launch_q <= '0;
    else if (window_end) launch_q <= {launch_q[RESULT_WINDOWS-2:0], launch};
  end

  assign result = launch_q[RESULT_WINDOWS-1];
  assign otable_kill_visit_valid_l5 = result.taken;
  assign result_live = result_phase && result.taken
      && result.generation == kill_otable_visit_generation_q;

  // MARKABLE ENTRIES
  // The walk may start on any table. Only a live visit changes the count of its set, and only
  // down, because without a new kill, a cancel reject or a WRITE no entry becomes markable. A
  // visit that finds an entry marks it unless a client cancel of its own round took it, so the
  // count after it is lower.
  logic [OPEN_SETS-1:0][LEFT_WIDTH-1:0] markable_q;
  logic [LEFT_WIDTH-1:0] markable_result;

  assign markable_result = markable_q[result.set];

  always_comb begin
    for (int set = 0; set < OPEN_SETS; set++) begin
      assume (markable_pick[set] <= LEFT_WIDTH'(WAYS));
    end
    if (result_phase && result.taken && !result_live) begin
      dropped_mark_m : assume (!otable_kill_visit_mark_l5);
      dropped_left_m : assume (otable_kill_visit_left_l5 == '0);
    end
    if (result_live) begin
      live_mark_m : assume (!otable_kill_visit_mark_l5 || markable_result != '0);
      live_left_m : assume (otable_kill_visit_left_l5 <= markable_result);
      live_drop_m : assume (markable_result == '0 || otable_kill_visit_left_l5 < markable_result);
    end
  end

  // WALK
  logic start;
  logic tracking_q;
  logic [BUDGET_WIDTH-1:0] budget;

  assign start = restart && !kill_regs_walking_q;

  function automatic logic [BUDGET_WIDTH-1:0] set_cost(logic [LEFT_WIDTH-1:0] markable);
    return markable >= LEFT_WIDTH'(2) ? BUDGET_WIDTH'(markable) + BUDGET_WIDTH'(4)
        : BUDGET_WIDTH'(1);
  endfunction

  // The budget of the sets from each set on, fixed at the start, so that the work left is read
  // from it instead of being summed again.
  logic [OPEN_SETS:0][BUDGET_WIDTH-1:0] suffix;
  logic [OPEN_SETS:0][BUDGET_WIDTH-1:0] suffix_q;

  always_comb begin
    suffix[OPEN_SETS] = '0;
    for (int set = OPEN_SETS - 1; set >= 0; set--)
    suffix[set] = suffix[set+1] + set_cost(markable_pick[set]);
    budget = suffix[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      markable_q <= '0;
      tracking_q <= 1'b0;
      suffix_q   <= '0;
    end else begin
      if (start) suffix_q <= suffix;
      if (start) markable_q <= markable_pick;
      else if (result_live) markable_q[result.set] <= otable_kill_visit_left_l5;
      tracking_q <= start || (tracking_q && kill_regs_walking_q);
    end
  end

  // IDLE WINDOWS
  // Windows whose slot a visit may take, counted down from the budget after the walk starts.
  logic idle_window;
  logic [BUDGET_WIDTH-1:0] idle_left_q;
  logic [TAIL_WIDTH-1:0] tail_q;

  assign idle_window = tracking_q && window_end && ingress_open_q && report_slot_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_left_q <= '0;
      tail_q      <= '0;
    end else if (start) begin
      idle_left_q <= budget;
      tail_q      <= '0;
    end else if (idle_window && idle_left_q != '0) begin
      idle_left_q <= idle_left_q - 1'b1;
      tail_q      <= TAIL_WIDTH'(1);
    end else if (idle_left_q == '0 && tail_q != TAIL_WIDTH'(WALK_TAIL)) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  // WORK LEFT
  // An upper bound on the idle windows the walk may still use: the cost of every set from the
  // oldest live first visit that can still rewind on, the pending revisits, and for that visit
  // its entries left after the first plus the windows until its result.
  localparam int WORK_WIDTH = BUDGET_WIDTH + 2;
  localparam logic [OPEN_SET_WIDTH:0] LAP_END = {1'b1, OPEN_SET_WIDTH'(0)};

  logic [RESULT_WINDOWS-1:0] outstanding;
  logic [RESULT_WINDOWS-1:0] live;
  logic [RESULT_WINDOWS-1:0] rewinder;
  logic [OPEN_SET_WIDTH:0] work_start;
  logic [WORK_WIDTH-1:0] work_left;
  logic [CREDIT_COUNT_WIDTH-1:0] outstanding_count;
  logic [CREDIT_COUNT_WIDTH-1:0] revisit_live_count;
  logic [OPEN_SET_WIDTH-1:0] revisit_set;

  assign revisit_set = u_kill_walker.revisit_q[OPEN_SET_WIDTH-1:0];

  always_comb begin
    outstanding_count  = '0;
    revisit_live_count = '0;
    for (int slot = 0; slot < RESULT_WINDOWS; slot++) begin
      outstanding[slot] = launch_q[slot].taken;
      if (slot == RESULT_WINDOWS - 1)
        outstanding[slot] = launch_q[slot].taken && !phase_q[2] && !phase_q[3];
      live[slot] = outstanding[slot] && launch_q[slot].generation == kill_otable_visit_generation_q;
      rewinder[slot] = live[slot] && !launch_q[slot].revisit
          && markable_q[launch_q[slot].set] >= LEFT_WIDTH'(2);
      outstanding_count = outstanding_count + CREDIT_COUNT_WIDTH'(outstanding[slot]);
      revisit_live_count = revisit_live_count
          + CREDIT_COUNT_WIDTH'(live[slot] && launch_q[slot].revisit);
    end

    work_start = u_kill_walker.next_q;
    work_left  = WORK_WIDTH'(u_kill_walker.revisit_count_q);
    for (int slot = 0; slot < RESULT_WINDOWS; slot++) begin
      if (rewinder[slot]) begin
        work_start = {1'b0, launch_q[slot].set} + 1'b1;
        work_left = WORK_WIDTH'(u_kill_walker.revisit_count_q)
            + WORK_WIDTH'(markable_q[launch_q[slot].set]) - WORK_WIDTH'(1)
            + WORK_WIDTH'(RESULT_WINDOWS - 1 - slot);
      end
    end
    work_left = work_left + WORK_WIDTH'(suffix_q[work_start]);
  end

  // ORDER IN FLIGHT
  // Dropped visits are older than live ones. Live revisits come before live first visits, only the
  // youngest of them is the last, and the first visits go up one set at a time from the set after
  // the revisited one to the set below the next set. Each visit sits in the walker's
  // flight queue at the place its age gives it.
  localparam int FLIGHT_INDEX_WIDTH = $clog2(CANCEL_QUEUE_DEPTH);

  logic [RESULT_WINDOWS-1:0] order_ok;
  logic [RESULT_WINDOWS-1:0] queue_ok;
  logic [FLIGHT_INDEX_WIDTH-1:0] flight_index;
  logic dropped_younger;
  logic revisit_younger;
  logic [OPEN_SET_WIDTH:0] first_bound;

  always_comb begin
    dropped_younger = 1'b0;
    revisit_younger = 1'b0;
    first_bound = u_kill_walker.next_q;
    flight_index = u_kill_walker.u_flight.write_pointer_q[FLIGHT_INDEX_WIDTH-1:0];
    for (int slot = 0; slot < RESULT_WINDOWS; slot++) begin
      order_ok[slot] = 1'b1;
      queue_ok[slot] = 1'b1;
      if (outstanding[slot]) begin
        flight_index = flight_index - 1'b1;
        queue_ok[slot] = u_kill_walker.u_flight.entry_q[flight_index]
            == {launch_q[slot].last, 1'b0, launch_q[slot].set};
        if (!live[slot]) begin
          order_ok[slot] = 1'b1;
        end else if (launch_q[slot].revisit) begin
          order_ok[slot] = launch_q[slot].set == revisit_set
              && first_bound == {1'b0, revisit_set} + 1'b1
              && (launch_q[slot].last ? !revisit_younger && u_kill_walker.revisit_count_q == '0
              : revisit_younger || u_kill_walker.revisit_count_q != '0);
          revisit_younger = 1'b1;
        end else begin
          order_ok[slot] = u_kill_walker.revisit_count_q == '0 && !revisit_younger
              && launch_q[slot].last
              && {1'b0, launch_q[slot].set} + 1'b1 == first_bound;
          first_bound = {1'b0, launch_q[slot].set};
        end
        if (!live[slot]) dropped_younger = 1'b1;
        else if (dropped_younger) order_ok[slot] = 1'b0;
      end
    end
  end

  // AGE IN FLIGHT
  // Cycles since the launch of the visit in each slot, to tie the tail to the visits still out.
  logic [1:0] phase_index;
  logic [RESULT_WINDOWS-1:0] age_ok;

  always_comb begin
    phase_index = '0;
    for (int phase = 0; phase < PHASES; phase++) begin
      if (phase_q[phase]) phase_index = 2'(phase);
    end
    for (int slot = 0; slot < RESULT_WINDOWS; slot++) begin
      age_ok[slot] = !outstanding[slot] || idle_left_q != '0
          || 5'(PHASES * slot) + 5'(phase_index) + 5'd1 >= 5'(tail_q);
    end
  end

  // PROPERTIES
  always_comb begin
    if (checking) begin
      walk_windows_a :
      assert (!(tracking_q && idle_left_q == '0 && tail_q == TAIL_WIDTH'(WALK_TAIL))
          || !kill_regs_walking_q);

      // Induction invariants
      phase_i : assert (u_kill_walker.phase_one_hot_q == phase_q);
      phase_one_hot_i : assert (phase_q != '0 && (phase_q & (phase_q - 1'b1)) == '0);
      tracking_i : assert (tracking_q || !kill_regs_walking_q);
      lap_i : assert (!tracking_q || u_kill_walker.lap_end_q == LAP_END);
      next_i : assert (!tracking_q || u_kill_walker.next_q <= LAP_END);
      done_i :
      assert (!tracking_q || u_kill_walker.active_q
          || (u_kill_walker.next_q == LAP_END && u_kill_walker.revisit_count_q == '0
          && outstanding_count == '0));
      credit_i :
      assert ((CREDIT_COUNT_WIDTH + 1)'(u_kill_walker.credit_q)
          + (CREDIT_COUNT_WIDTH + 1)'(u_kill_walker.flight_count)
          + (CREDIT_COUNT_WIDTH + 1)'(u_kill_walker.cancel_fill_count)
          == (CREDIT_COUNT_WIDTH + 1)'(CANCEL_QUEUE_DEPTH));
      flight_i : assert (u_kill_walker.flight_count == outstanding_count);
      revisit_next_i :
      assert (u_kill_walker.revisit_count_q == '0
          || u_kill_walker.next_q == u_kill_walker.revisit_q + 1'b1);
      revisit_order_i :
      assert (!tracking_q || (u_kill_walker.revisit_count_q == '0 && revisit_live_count == '0)
          || u_kill_walker.revisit_q < u_kill_walker.next_q);
      revisit_left_i :
      assert (!tracking_q || (u_kill_walker.revisit_count_q == '0 && revisit_live_count == '0)
          || CREDIT_COUNT_WIDTH'(markable_q[revisit_set])
          <= CREDIT_COUNT_WIDTH'(u_kill_walker.revisit_count_q) + revisit_live_count);
      for (int set = 0; set < OPEN_SETS; set++) begin
        assert (!tracking_q || (OPEN_SET_WIDTH + 1)'(set) < work_start
            || suffix_q[set] == suffix_q[set+1] + set_cost(markable_q[set]));
      end
      suffix_end_i : assert (suffix_q[OPEN_SETS] == '0);
      for (int slot = 0; slot < RESULT_WINDOWS; slot++) begin
        assert (!tracking_q || order_ok[slot]);
        assert (queue_ok[slot]);
      end
      for (int set = 0; set < OPEN_SETS; set++) begin
        assert (markable_q[set] <= LEFT_WIDTH'(WAYS));
      end
      for (int slot = 0; slot < RESULT_WINDOWS; slot++) begin
        assert (!tracking_q || age_ok[slot]);
      end
      cancel_fill_i :
      assert (u_kill_walker.cancel_fill_count == '0
          || (u_kill_walker.cancel_fill_count == CREDIT_COUNT_WIDTH'(1) && phase_q[2]));
      revisit_count_i : assert (u_kill_walker.revisit_count_q <= LEFT_WIDTH'(WAYS));
      work_i : assert (!tracking_q || WORK_WIDTH'(idle_left_q) >= work_left);
    end
  end

endmodule
