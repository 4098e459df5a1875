module erd_verdict_wheel_formal_chk
  import erd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic     [  CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    input logic                               decide_wheel_valid_l5,
    input logic     [  CYCLE_STAMP_WIDTH-1:0] decide_wheel_arrival_l5,
    input verdict_t                           decide_wheel_verdict_l5,
    input logic                               verdict_valid,
    input logic                               verdict_accept,
    input logic     [       REASON_WIDTH-1:0] verdict_reason,
    input logic     [SESSION_FIELD_WIDTH-1:0] verdict_session,
    input logic     [         COID_WIDTH-1:0] verdict_client_order_id,
    input logic     [     SEQUENCE_WIDTH-1:0] verdict_sequence
);

  // The proof holds for a decide 2 to 30 cycles after the first beat. These bounds are checked here
  // because the proof assumes them.
  localparam int unsigned DECIDE_MIN_AGE = 2;
  localparam int unsigned DECIDE_MAX_AGE = 30;
  localparam int unsigned STAMP_WIDTH = CYCLE_STAMP_WIDTH;
  localparam int unsigned STAMPS = 1 << STAMP_WIDTH;
  localparam int unsigned WINDOW_LSB = PHASE_WIDTH;
  localparam logic [STAMP_WIDTH-1:0] LATENCY_AGE = STAMP_WIDTH'(VERDICT_LATENCY);

  // PENDING ORDERS BY AGE
  logic [STAMP_WIDTH-1:0] decide_age;
  logic [VERDICT_LATENCY:1] pending_q;
  logic [VERDICT_LATENCY:1] pending_d;
  logic window_taken;

  assign decide_age = ingress_all_cycle_q - decide_wheel_arrival_l5;

  always_comb begin
    pending_d = {pending_q[VERDICT_LATENCY-1:1], 1'b0};
    if (decide_wheel_valid_l5 && int'(decide_age) < VERDICT_LATENCY) begin
      pending_d[int'(decide_age)+1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending_q <= '0;
    else pending_q <= pending_d;
  end

  always_comb begin
    window_taken = 1'b0;
    for (int age = 1; age <= VERDICT_LATENCY; age++) begin
      if (pending_q[age] && (ingress_all_cycle_q - STAMP_WIDTH'(age)) >> WINDOW_LSB
          == decide_wheel_arrival_l5 >> WINDOW_LSB) begin
        window_taken = 1'b1;
      end
    end
  end

  // DECIDED VERDICTS BY ARRIVAL STAMP
  verdict_t decided_q[STAMPS];
  verdict_t expect_verdict;

  always_ff @(posedge clk) begin
    if (decide_wheel_valid_l5) decided_q[decide_wheel_arrival_l5] <= decide_wheel_verdict_l5;
  end

  assign expect_verdict = decided_q[ingress_all_cycle_q-LATENCY_AGE];

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // DECIDE STREAM, assumed by the proof
  cycle_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ingress_all_cycle_q == $past(
      ingress_all_cycle_q
  ) + 1'b1);
  decide_age_a :
  assert property (@(posedge clk) disable iff (!rst_n) decide_wheel_valid_l5 |->
      int'(decide_age) >= DECIDE_MIN_AGE && int'(decide_age) <= DECIDE_MAX_AGE);
  one_per_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) decide_wheel_valid_l5 |-> !window_taken);

  // RELEASE TIME, once and only once
  release_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid == pending_q[VERDICT_LATENCY]);

  // RELEASED VERDICT
  release_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q[VERDICT_LATENCY] |->
      verdict_accept == expect_verdict.accept
      && verdict_reason == expect_verdict.reason
      && verdict_session == expect_verdict.session
      && verdict_client_order_id == expect_verdict.client_order_id
      && verdict_sequence == expect_verdict.sequence_number);

  // verilator lint_on SYNCASYNCNET

endmodule
