// Cancel-all walker over the open-order sets, with its credits and gate cancel queue.
module erd_kill_walker
  import erd_pkg::*;
#(
    localparam int POINTER_WIDTH = OPEN_SET_WIDTH + 1,
    localparam int CREDIT_WIDTH  = $clog2(CANCEL_QUEUE_DEPTH) + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] ingress_all_phase_q,

    // KILL BITS
    input logic kill_walker_rise,  // a kill bit goes from 0 to 1 at the end of this cycle
    input logic kill_walker_any_q,

    // VISITS
    output logic                              kill_ingress_visit_valid,
    output logic         [OPEN_SET_WIDTH-1:0] kill_ingress_visit_set,
    input  logic                              ingress_kill_visit_taken,
    // Only the keys of the marked entry are read.
    // verilator lint_off UNUSEDSIGNAL
    input  order_entry_t                      otable_kill_visit_entry_a1,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                              otable_kill_visit_done_a1,
    input  logic                              otable_kill_visit_mark_a1,
    input  logic                              otable_kill_rewalk_a1,

    // GATE CANCELS
    output logic         kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input  logic         ingress_kill_cancel_ready,

    output logic kill_regs_walking_q
);

  localparam logic [PHASE_WIDTH-1:0] PHASE_WINDOW_LAST = 2'd3;
  localparam logic [CREDIT_WIDTH-1:0] CREDITS = CREDIT_WIDTH'(CANCEL_QUEUE_DEPTH);

  // An order applies in round W+4 of its arrival window, so after five window ends every order that
  // sampled the kill bits before the kill has applied.
  localparam int QUIET_WINDOWS = 5;
  localparam int QUIET_WIDTH = $clog2(QUIET_WINDOWS + 1);

  logic window_end;

  assign window_end = ingress_all_phase_q == PHASE_WINDOW_LAST;

  // RING POINTERS
  // Wrap-bit ring pointers over the sets (High-Performance Superscalar CPU: Microarchitecture
  // Analysis and Design, section 9.3). The walk stays on the current set until a visit to it marks
  // nothing, and a lap ends when the current set reaches the lap end, one wrap ahead of its start.
  logic [POINTER_WIDTH-1:0] current_q;
  logic [POINTER_WIDTH-1:0] current_d;
  logic [POINTER_WIDTH-1:0] lap_end_q;
  logic [POINTER_WIDTH-1:0] lap_end_d;
  logic [QUIET_WIDTH-1:0] quiet_q;
  logic [QUIET_WIDTH-1:0] quiet_d;
  logic active_q;
  logic active_d;
  logic settle_q;  // a new walk waits for the visits of the last one
  logic settle_d;

  // IN FLIGHT
  logic [CREDIT_WIDTH-1:0] credit_q;
  logic [CREDIT_WIDTH-1:0] credit_d;
  logic [CREDIT_WIDTH-1:0] flight_q;
  logic [CREDIT_WIDTH-1:0] flight_d;
  logic [CREDIT_WIDTH-1:0] stale_q;  // visits in flight to a set already passed
  logic [CREDIT_WIDTH-1:0] stale_d;

  // RESULTS
  // Results return in launch order, and every visit goes to the current set, so the first result
  // after the stale ones is for the current set. Visits never run ahead of the current set, because a
  // visit to a later set could mark its entry before the current set is finished.
  logic visit_result;
  logic result_counts;
  logic step;
  logic restart;
  logic start;
  logic walk_done;
  logic cancel_pop;

  assign visit_result = otable_kill_visit_mark_a1 || otable_kill_visit_done_a1;
  assign result_counts = visit_result && stale_q == '0 && active_q;
  assign step = result_counts && otable_kill_visit_done_a1;

  // WALK CONTROL
  // A new kill or a rejected gate cancel starts a lap from the current set, or from set 0 when no
  // walk runs. After a new kill the lap start follows the current set until the quiet windows pass.
  assign restart = kill_walker_rise || (otable_kill_rewalk_a1 && kill_walker_any_q);
  assign start = restart && !active_q;
  assign walk_done = active_q && quiet_q == '0 && current_q == lap_end_q;
  assign active_d = restart || (active_q && !walk_done);

  always_comb begin
    current_d = current_q + POINTER_WIDTH'(step);
    if (start) current_d = '0;
  end

  always_comb begin
    quiet_d = quiet_q;
    if (kill_walker_rise) quiet_d = QUIET_WIDTH'(QUIET_WINDOWS);
    else if (window_end && quiet_q != '0) quiet_d = quiet_q - 1'b1;
  end

  always_comb begin
    lap_end_d = lap_end_q;
    if (restart || quiet_q != '0) begin
      lap_end_d = {~current_d[POINTER_WIDTH-1], current_d[POINTER_WIDTH-2:0]};
    end
  end

  // LAUNCH
  // A visit needs a credit, and no visit goes out once the current set reaches the lap end.
  assign kill_ingress_visit_valid = active_q && !settle_q && credit_q != '0
      && current_q != lap_end_q;
  assign kill_ingress_visit_set = current_q[OPEN_SET_WIDTH-1:0];

  // Visits in flight when the current set moves on, or when a walk starts, are stale. That includes
  // one taken in the same cycle, because it went to the old set.
  always_comb begin
    flight_d = flight_q + CREDIT_WIDTH'(ingress_kill_visit_taken) - CREDIT_WIDTH'(visit_result);
    stale_d  = stale_q;
    if (step || start) stale_d = flight_d;
    else if (visit_result && stale_q != '0) stale_d = stale_q - 1'b1;
  end

  assign settle_d = (start || settle_q) && stale_d != '0;

  // A marked visit keeps its credit until its cancel leaves the queue.
  assign credit_d = credit_q - CREDIT_WIDTH'(ingress_kill_visit_taken)
      + CREDIT_WIDTH'(otable_kill_visit_done_a1) + CREDIT_WIDTH'(cancel_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q           <= '0;
      lap_end_q           <= '0;
      quiet_q             <= '0;
      active_q            <= 1'b0;
      settle_q            <= 1'b0;
      kill_regs_walking_q <= 1'b0;
      credit_q            <= CREDITS;
      flight_q            <= '0;
      stale_q             <= '0;
    end else begin
      current_q           <= current_d;
      lap_end_q           <= lap_end_d;
      quiet_q             <= quiet_d;
      active_q            <= active_d;
      settle_q            <= settle_d;
      kill_regs_walking_q <= active_d || credit_d != CREDITS;
      credit_q            <= credit_d;
      flight_q            <= flight_d;
      stale_q             <= stale_d;
    end
  end

  // CANCEL QUEUE
  // Client data of a gate cancel is zero, so only the keys are queued.
  // verilator lint_off UNUSEDSIGNAL
  order_beat0_t cancel_push_record;
  // verilator lint_on UNUSEDSIGNAL
  localparam int CANCEL_KEY_WIDTH = $bits(
      cancel_push_record
  ) - $bits(
      cancel_push_record.client_data
  );

  logic [CANCEL_KEY_WIDTH-1:0] cancel_pop_keys;
  // Credits guarantee room, which the checker verifies on these.
  // verilator lint_off UNUSEDSIGNAL
  logic cancel_push_ready;
  logic [CREDIT_WIDTH-1:0] cancel_fill_count;
  logic [CREDIT_WIDTH-1:0] cancel_free_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    cancel_push_record                 = '0;
    cancel_push_record.kind            = KIND_ORDER;
    cancel_push_record.order_type      = ORDER_CANCEL;
    cancel_push_record.side            = otable_kill_visit_entry_a1.side ? SIDE_SELL : SIDE_BUY;
    cancel_push_record.session         = SESSION_FIELD_WIDTH'(otable_kill_visit_entry_a1.session);
    cancel_push_record.account         = otable_kill_visit_entry_a1.account;
    cancel_push_record.instrument      = otable_kill_visit_entry_a1.instrument;
    cancel_push_record.client_order_id = otable_kill_visit_entry_a1.client_order_id;
  end

  erd_fifo #(
      .DEPTH(CANCEL_QUEUE_DEPTH),
      .WIDTH(CANCEL_KEY_WIDTH)
  ) u_cancel_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(otable_kill_visit_mark_a1),
      .push_ready(cancel_push_ready),
      .push_data (cancel_push_record[CANCEL_KEY_WIDTH-1:0]),
      .pop_valid (kill_ingress_cancel_valid),
      .pop_ready (ingress_kill_cancel_ready),
      .pop_data  (cancel_pop_keys),
      .fill_count(cancel_fill_count),
      .free_count(cancel_free_count)
  );

  assign cancel_pop = kill_ingress_cancel_valid && ingress_kill_cancel_ready;
  assign kill_ingress_cancel_record = order_beat0_t'($bits(order_beat0_t)'(cancel_pop_keys));

endmodule
