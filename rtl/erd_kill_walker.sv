// Cancel-all walker over the open-order sets, with its credits and gate cancel queue.
module erd_kill_walker
  import erd_pkg::*;
#(
    localparam int POINTER_WIDTH = OPEN_SET_WIDTH + 1,
    localparam int CREDIT_WIDTH  = $clog2(CANCEL_QUEUE_DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // KILL BITS
    input logic kill_walker_rise,  // a kill bit goes from 0 to 1 at the end of this cycle
    input logic kill_walker_any_q,

    // VISITS
    output logic                               kill_ingress_visit_valid_q,
    output visit_t                             kill_ingress_visit_q,
    input  logic                               kill_walker_visit_taken,
    input  logic                               kill_walker_write_taken,
    output logic                               kill_otable_visit_generation_q,
    input  logic                               otable_kill_visit_valid_l5,
    input  logic                               otable_kill_visit_mark_l5,
    // Only the keys of the marked entry are read.
    // verilator lint_off UNUSEDSIGNAL
    input  order_entry_t                       otable_kill_visit_entry_l5,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [VISIT_LEFT_WIDTH-1:0] otable_kill_visit_left_l5,
    input  logic                               otable_kill_rewalk_l5,

    // GATE CANCELS
    output logic         kill_ingress_cancel_valid,
    output order_beat0_t kill_ingress_cancel_record,
    input  logic         ingress_kill_cancel_ready,

    output logic kill_regs_walking_q
);

  localparam int PHASE_L5 = 1;
  localparam logic [CREDIT_WIDTH-1:0] CREDITS = CREDIT_WIDTH'(CANCEL_QUEUE_DEPTH);

  // A rewind moves the pointer back by up to four sets while a restart may have put the lap end
  // 2^n ahead, so the wrap-bit compare needs 2^n + 4 < 2^(n+1).
  if (OPEN_SETS < 8) begin : g_sets_check
    $error("erd_kill_walker needs at least eight open-order sets");
  end

  // PHASE
  logic [PHASES-1:0] phase_one_hot_q;
  logic result_phase;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      // verilator lint_off PINCONNECTEMPTY
      .phase_q        (),                // only the one-hot decode is used
      // verilator lint_on PINCONNECTEMPTY
      .phase_one_hot_q(phase_one_hot_q)
  );

  assign result_phase = phase_one_hot_q[PHASE_L5];

  // RING POINTERS
  // Wrap-bit ring pointers over the sets (High-Performance Superscalar CPU: Microarchitecture
  // Analysis and Design, section 9.3). A lap ends when the next set reaches the lap end, one wrap
  // ahead of where the lap began.
  logic [POINTER_WIDTH-1:0] next_q;
  logic [POINTER_WIDTH-1:0] next_d;
  logic [POINTER_WIDTH-1:0] lap_end_q;
  logic [POINTER_WIDTH-1:0] lap_end_d;
  logic [POINTER_WIDTH-1:0] revisit_q;
  logic [POINTER_WIDTH-1:0] revisit_d;
  logic [VISIT_LEFT_WIDTH-1:0] revisit_count_q;
  logic [VISIT_LEFT_WIDTH-1:0] revisit_count_d;
  logic active_q;
  logic active_d;
  logic generation_d;

  // IN FLIGHT
  typedef struct packed {
    logic last;  // no later visit to the same set was launched
    logic [POINTER_WIDTH-1:0] pointer;
  } flight_t;

  flight_t flight_push;
  flight_t flight_head;
  logic [CREDIT_WIDTH-1:0] credit_q;
  logic [CREDIT_WIDTH-1:0] credit_d;
  logic [CREDIT_WIDTH-1:0] flight_count;
  // Credits bound the visits in flight, which the checker verifies on these.
  // verilator lint_off UNUSEDSIGNAL
  logic flight_push_ready;
  logic flight_head_valid;
  logic [CREDIT_WIDTH-1:0] flight_free_count;
  // verilator lint_on UNUSEDSIGNAL

  // RESULTS
  // Results return in launch order, one per visit, dropped ones included.
  logic visit_result;
  logic visit_mark;
  logic visit_done;
  logic rewind;
  logic rewalk;
  logic restart;
  logic start;
  logic walk_done;
  logic cancel_pop;

  assign visit_result = result_phase && otable_kill_visit_valid_l5;
  assign visit_mark = visit_result && otable_kill_visit_mark_l5;
  assign visit_done = visit_result && !otable_kill_visit_mark_l5;
  assign rewalk = result_phase && otable_kill_rewalk_l5;

  // A dropped visit reports nothing left, so only the last live visit to a set can rewind.
  assign rewind = visit_result && flight_head.last && otable_kill_visit_left_l5 != '0;

  // WALK CONTROL
  // A new kill, a rejected gate cancel or an open-order WRITE taking its report slot starts a lap
  // from the next set, or from set 0 when no walk runs. Every visit launched from this cycle on
  // applies after the orders the kill did not reject and after the WRITE.
  assign restart = kill_walker_rise
      || ((rewalk || kill_walker_write_taken) && kill_walker_any_q);
  assign start = restart && !active_q;
  assign walk_done = active_q && next_q == lap_end_q && revisit_count_q == '0
      && flight_count == '0;
  assign active_d = restart || (active_q && !walk_done);

  // LAUNCH
  logic revisiting;
  logic [POINTER_WIDTH-1:0] launch_pointer;
  logic visit_valid_d;
  visit_t visit_d;

  assign revisiting = revisit_count_q != '0;
  assign launch_pointer = revisiting ? revisit_q : next_q;

  // Register the offer from the next state, so that ingress samples a flop and the offer still
  // follows the current state.
  assign visit_valid_d = active_d && credit_d != '0 && (revisit_count_d != '0 || next_d != lap_end_d);
  assign visit_d.set = revisit_count_d != '0 ? revisit_d[OPEN_SET_WIDTH-1:0]
      : next_d[OPEN_SET_WIDTH-1:0];
  assign visit_d.generation = generation_d;

  assign flight_push.pointer = launch_pointer;
  assign flight_push.last = !revisiting || revisit_count_q == VISIT_LEFT_WIDTH'(1);

  // NEXT SET
  // A rewind at phase 1 sends the walk back to the set of the result, and a launch comes only at
  // phase 3, so the two never meet. A start needs an idle walker, which launches nothing.
  logic [POINTER_WIDTH-1:0] lap_start;

  always_comb begin
    lap_start = next_q;
    if (rewind) lap_start = flight_head.pointer + 1'b1;
    if (start) lap_start = '0;
  end

  always_comb begin
    next_d = lap_start + POINTER_WIDTH'(kill_walker_visit_taken && !revisiting);
    revisit_d = revisit_q;
    revisit_count_d = revisit_count_q - VISIT_LEFT_WIDTH'(kill_walker_visit_taken && revisiting);
    if (rewind) begin
      revisit_d = flight_head.pointer;
      revisit_count_d = otable_kill_visit_left_l5;
    end
    if (start) revisit_count_d = '0;
  end

  // The lap end comes from the next set before a launch in the same cycle, because that visit
  // already counts for the new lap.
  always_comb begin
    lap_end_d = lap_end_q;
    if (restart) lap_end_d = {~lap_start[POINTER_WIDTH-1], lap_start[POINTER_WIDTH-2:0]};
  end

  assign generation_d = kill_otable_visit_generation_q ^ rewind;

  // CREDITS
  // A marked visit keeps its credit until its cancel leaves the queue.
  assign credit_d = credit_q - CREDIT_WIDTH'(kill_walker_visit_taken)
      + CREDIT_WIDTH'(visit_done) + CREDIT_WIDTH'(cancel_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q                         <= '0;
      lap_end_q                      <= '0;
      revisit_q                      <= '0;
      revisit_count_q                <= '0;
      active_q                       <= 1'b0;
      kill_otable_visit_generation_q <= 1'b0;
      kill_regs_walking_q            <= 1'b0;
      credit_q                       <= CREDITS;
      kill_ingress_visit_valid_q     <= 1'b0;
      kill_ingress_visit_q           <= '0;
    end else begin
      next_q                         <= next_d;
      lap_end_q                      <= lap_end_d;
      revisit_q                      <= revisit_d;
      revisit_count_q                <= revisit_count_d;
      active_q                       <= active_d;
      kill_otable_visit_generation_q <= generation_d;
      kill_regs_walking_q            <= active_d || credit_d != CREDITS;
      credit_q                       <= credit_d;
      kill_ingress_visit_valid_q     <= visit_valid_d;
      kill_ingress_visit_q           <= visit_d;
    end
  end

  erd_fifo #(
      .DEPTH(CANCEL_QUEUE_DEPTH),
      .WIDTH($bits(flight_t))
  ) u_flight (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(kill_walker_visit_taken),
      .push_ready(flight_push_ready),
      .push_data (flight_push),
      .pop_valid (flight_head_valid),
      .pop_ready (visit_result),
      .pop_data  (flight_head),
      .fill_count(flight_count),
      .free_count(flight_free_count)
  );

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

  logic [CANCEL_KEY_WIDTH-1:0] cancel_head_q;
  logic [CANCEL_KEY_WIDTH-1:0] cancel_rest_keys;
  logic cancel_head_free;
  logic cancel_head_load;
  logic cancel_rest_valid;
  logic cancel_rest_push;
  logic cancel_rest_pop;
  logic [CREDIT_WIDTH-1:0] cancel_rest_count;
  // The credits bound the whole queue, which the checker verifies on these.
  // verilator lint_off UNUSEDSIGNAL
  logic cancel_push_ready;
  logic [CREDIT_WIDTH-1:0] cancel_fill_count;
  logic cancel_rest_ready;
  logic [CREDIT_WIDTH-1:0] cancel_rest_free;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    cancel_push_record                 = '0;
    cancel_push_record.kind            = KIND_ORDER;
    cancel_push_record.order_type      = ORDER_CANCEL;
    cancel_push_record.side            = otable_kill_visit_entry_l5.side ? SIDE_SELL : SIDE_BUY;
    cancel_push_record.session         = SESSION_FIELD_WIDTH'(otable_kill_visit_entry_l5.session);
    cancel_push_record.account         = otable_kill_visit_entry_l5.account;
    cancel_push_record.instrument      = otable_kill_visit_entry_l5.instrument;
    cancel_push_record.client_order_id = otable_kill_visit_entry_l5.client_order_id;
  end

  // The oldest cancel waits in a head register of its own, so ingress samples flops. The FIFO
  // behind it keeps the rest, and together they give the order and timing of one first-word
  // fall-through queue of CANCEL_QUEUE_DEPTH entries.
  assign cancel_pop = kill_ingress_cancel_valid && ingress_kill_cancel_ready;
  assign cancel_head_free = !kill_ingress_cancel_valid || cancel_pop;
  assign cancel_rest_pop = cancel_head_free && cancel_rest_valid;
  assign cancel_rest_push = visit_mark && !(cancel_head_free && !cancel_rest_valid);
  assign cancel_head_load = cancel_head_free && (cancel_rest_valid || visit_mark);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_ingress_cancel_valid <= 1'b0;
    else kill_ingress_cancel_valid <= !cancel_head_free || cancel_rest_valid || visit_mark;
  end

  always_ff @(posedge clk) begin
    if (cancel_head_load) begin
      cancel_head_q <= cancel_rest_valid ? cancel_rest_keys : cancel_push_record[CANCEL_KEY_WIDTH-1:0];
    end
  end

  erd_fifo #(
      .DEPTH(CANCEL_QUEUE_DEPTH),
      .WIDTH(CANCEL_KEY_WIDTH)
  ) u_cancel_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cancel_rest_push),
      .push_ready(cancel_rest_ready),
      .push_data (cancel_push_record[CANCEL_KEY_WIDTH-1:0]),
      .pop_valid (cancel_rest_valid),
      .pop_ready (cancel_rest_pop),
      .pop_data  (cancel_rest_keys),
      .fill_count(cancel_rest_count),
      .free_count(cancel_rest_free)
  );

  assign cancel_fill_count = cancel_rest_count + CREDIT_WIDTH'(kill_ingress_cancel_valid);
  assign cancel_push_ready = cancel_fill_count < CREDITS;
  assign kill_ingress_cancel_record = order_beat0_t'($bits(order_beat0_t)'(cancel_head_q));

endmodule
