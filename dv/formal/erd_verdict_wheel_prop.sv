module erd_verdict_wheel_prop
  import erd_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             decide_valid,
    input logic     [CYCLE_STAMP_WIDTH-1:0] decide_arrival,
    input verdict_t                         decide_verdict,
    input logic                             tracked_pick
);

  // Decide may come 2 to 30 cycles after the first beat. The gate decides within 19 cycles, and
  // the wheel is proved over the wider range that its slots allow.
  localparam int unsigned DECIDE_MIN_AGE = 2;
  localparam int unsigned DECIDE_MAX_AGE = 30;
  localparam int unsigned STAMP_WIDTH = CYCLE_STAMP_WIDTH;
  localparam int unsigned WINDOW_LSB = PHASE_WIDTH;
  localparam logic [STAMP_WIDTH-1:0] LATENCY_AGE = STAMP_WIDTH'(VERDICT_LATENCY);

  logic                           verdict_valid;
  logic                           verdict_accept;
  logic [       REASON_WIDTH-1:0] verdict_reason;
  logic [SESSION_FIELD_WIDTH-1:0] verdict_session;
  logic [         COID_WIDTH-1:0] verdict_client_order_id;
  logic [     SEQUENCE_WIDTH-1:0] verdict_sequence;

  // Free-running cycle stamp with a free start value
  logic [        STAMP_WIDTH-1:0] cycle_q;

  always_ff @(posedge clk) cycle_q <= cycle_q + 1'b1;

  erd_verdict_wheel u_wheel (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ingress_all_cycle_q    (cycle_q),
      .decide_wheel_valid_l5  (decide_valid),
      .decide_wheel_arrival_l5(decide_arrival),
      .decide_wheel_verdict_l5(decide_verdict),
      .verdict_valid          (verdict_valid),
      .verdict_accept         (verdict_accept),
      .verdict_reason         (verdict_reason),
      .verdict_session        (verdict_session),
      .verdict_client_order_id(verdict_client_order_id),
      .verdict_sequence       (verdict_sequence)
  );

  // RESET
  logic checking;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(),
      .checking (checking),
      .phase_q  ()
  );

  // PENDING ORDERS BY AGE
  // Bit a is set while an order of age a (cycles since its first beat) has been decided and not
  // yet released.
  logic [STAMP_WIDTH-1:0] decide_age;
  logic [VERDICT_LATENCY:1] pending_q;
  logic [VERDICT_LATENCY:1] pending_d;
  logic window_taken;

  assign decide_age = cycle_q - decide_arrival;

  always_comb begin
    pending_d = {pending_q[VERDICT_LATENCY-1:1], 1'b0};
    if (decide_valid) pending_d[decide_age+1'b1] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= '0;
    else pending_q <= pending_d;
  end

  always_comb begin
    window_taken = 1'b0;
    for (int age = 1; age <= VERDICT_LATENCY; age++) begin
      if (pending_q[age] && (cycle_q - STAMP_WIDTH'(age)) >> WINDOW_LSB == decide_arrival >> WINDOW_LSB)
        window_taken = 1'b1;
    end
  end

  // DECIDE STREAM
  always_comb begin
    if (decide_valid) begin
      decide_age_min_m : assume (decide_age >= STAMP_WIDTH'(DECIDE_MIN_AGE));
      decide_age_max_m : assume (decide_age <= STAMP_WIDTH'(DECIDE_MAX_AGE));
      one_per_window_m : assume (!window_taken);
    end
  end

  // TRACKED ORDER
  // The first decide with tracked_pick high after reset, followed to its release.
  logic tracked_take;
  logic tracked_done_q;
  logic tracked_pending_q;
  logic [STAMP_WIDTH-1:0] tracked_arrival_q;
  verdict_t tracked_verdict_q;
  logic tracked_due;

  assign tracked_take = decide_valid && tracked_pick && !tracked_done_q;
  assign tracked_due  = tracked_pending_q && cycle_q - tracked_arrival_q == LATENCY_AGE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_done_q    <= 1'b0;
      tracked_pending_q <= 1'b0;
    end else if (tracked_take) begin
      tracked_done_q    <= 1'b1;
      tracked_pending_q <= 1'b1;
    end else if (tracked_due) begin
      tracked_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (tracked_take) begin
      tracked_arrival_q <= decide_arrival;
      tracked_verdict_q <= decide_verdict;
    end
  end

  // INDUCTION INVARIANTS
  // These tie the wheel's slots to the pending vector so that k-induction closes in a few steps.
  // They reach into the wheel and are not requirements of the block.
  localparam int unsigned SLOTS = VERDICT_LATENCY / PHASES;
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);

  logic [STAMP_WIDTH-1:0] slot_age[SLOTS];
  logic [STAMP_WIDTH-1:0] pending_stamp[VERDICT_LATENCY];
  logic [SLOT_WIDTH-1:0] tracked_slot;
  logic [STAMP_WIDTH-1:0] tracked_age;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_age[slot] = cycle_q - u_wheel.slot_stamp_q[slot];
    end
    for (int age = 1; age < VERDICT_LATENCY; age++) begin
      pending_stamp[age] = cycle_q - STAMP_WIDTH'(age);
    end
  end

  assign tracked_slot = tracked_arrival_q[WINDOW_LSB+:SLOT_WIDTH];
  assign tracked_age  = cycle_q - tracked_arrival_q;

  always_comb begin
    if (checking) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (u_wheel.slot_valid_q[slot]) begin
          assert (u_wheel.slot_stamp_q[slot][WINDOW_LSB+:SLOT_WIDTH] == SLOT_WIDTH'(slot));
          assert (slot_age[slot] != '0 && slot_age[slot] < LATENCY_AGE);
          assert (pending_q[slot_age[slot]]);
        end
      end
      for (int age = 1; age < VERDICT_LATENCY; age++) begin
        if (pending_q[age]) begin
          assert (u_wheel.slot_valid_q[pending_stamp[age][WINDOW_LSB+:SLOT_WIDTH]]);
          assert (u_wheel.slot_stamp_q[pending_stamp[age][WINDOW_LSB+:SLOT_WIDTH]]
                  == pending_stamp[age]);
        end
      end
      if (tracked_pending_q) begin
        tracked_age_a : assert (tracked_age != '0 && tracked_age <= LATENCY_AGE);
        tracked_counted_a : assert (pending_q[tracked_age]);
        if (tracked_age < LATENCY_AGE) begin
          tracked_held_a : assert (u_wheel.slot_verdict_q[tracked_slot] == tracked_verdict_q);
        end
      end
    end
  end

  // RELEASE TIME, once and only once
  always_comb begin
    if (checking) release_exact_a : assert (verdict_valid == pending_q[VERDICT_LATENCY]);
  end

  // RELEASED VERDICT
  always_comb begin
    if (checking && tracked_due) begin
      tracked_valid_a : assert (verdict_valid);
      tracked_accept_a : assert (verdict_accept == tracked_verdict_q.accept);
      tracked_reason_a : assert (verdict_reason == tracked_verdict_q.reason);
      tracked_session_a : assert (verdict_session == tracked_verdict_q.session);
      tracked_id_a : assert (verdict_client_order_id == tracked_verdict_q.client_order_id);
      tracked_sequence_a : assert (verdict_sequence == tracked_verdict_q.sequence_number);
    end
  end

endmodule
