// Session buckets as loop variables of the round, and the session and account refill products.
module erd_token_buckets
  import erd_pkg::*;
#(
    localparam int REFILL_WIDTH = TOKEN_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    // The refills read only keys, times, types and error flags of the lanes.
    // verilator lint_off UNUSEDSIGNAL
    input lane_t                                     ingress_all_order_w2,
    input lane_t                                     ingress_all_order_w3,
    input lane_t                                     ingress_all_order_w4,
    input lane_t                                     ingress_all_order_w5,
    input session_config_t [           SESSIONS-1:0] regs_all_session_q,
    input account_row_t                              tables_all_order_account_w2,
    input logic            [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    // verilator lint_on UNUSEDSIGNAL

    // ACCOUNT REFILL
    input  logic [   TOD_WIDTH-1:0] expo_kill_bucket_time_w3,  // phases 2 and 3 of W+3
    output logic [REFILL_WIDTH-1:0] kill_expo_refill_l1,

    // SESSION BUCKET IN THE LOOP
    input  logic eval_kill_accept_l4,
    output logic kill_eval_session_rate_l3
);

  // Refill schedule over the phases of one window. The session product belongs to the order in w2,
  // the account product to the order in w3, so both share the subtractor and the multiplier.
  localparam int PHASE_SESSION_TIME = 0;  // W+2, last session time
  localparam int PHASE_SESSION_ELAPSED = 1;  // W+2
  localparam int PHASE_SESSION_TREE = 2;  // W+2, also the account elapsed time of W+3
  localparam int PHASE_ACCOUNT_TREE = 3;  // W+3, also the session refill of W+2
  localparam int PHASE_ACCOUNT_REFILL = 0;  // W+4, L0

  // Loop stages of the session bucket
  localparam int PHASE_L0 = 0;  // also L4 of the round before
  localparam int PHASE_L1 = 1;
  localparam int PHASE_L2 = 2;
  localparam int PHASE_L3 = 3;

  localparam int ELAPSED_WIDTH = TOKEN_WIDTH + 2;
  localparam int LEVEL_SUM_WIDTH = TOKEN_WIDTH + 2;
  localparam int WHOLE_TOKEN_WIDTH = TOKEN_WIDTH - TOKEN_FRACTION_WIDTH;

  // An elapsed time of 2^(TOKEN_WIDTH+1) ns or more saturates any nonzero rate, so it is clamped
  // there and the multiplier stays narrow.
  localparam logic [ELAPSED_WIDTH-1:0] ELAPSED_CLAMP = ELAPSED_WIDTH'(1) << REFILL_WIDTH;

  // LANE HELPERS
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic touches_session(lane_t lane);
    return uses_buckets(lane) && lane.session < SESSION_FIELD_WIDTH'(SESSIONS);
  endfunction

  function automatic logic takes_token(lane_t lane);
    return lane.event_type == ORDER_NEW || lane.event_type == ORDER_REPLACE;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // PHASE
  logic [PHASES-1:0] phase_one_hot_q;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      // verilator lint_off PINCONNECTEMPTY
      .phase_q        (),                // only the one-hot decode is used
      // verilator lint_on PINCONNECTEMPTY
      .phase_one_hot_q(phase_one_hot_q)
  );

  // SESSION CONFIG SAMPLE
  // The session field of the newest first beat stays on ingress_kill_session_q until the next first
  // beat, which is in the next window at the earliest. At phase 0 of W+1 it is therefore the field
  // of the order in that round, and commits switch the configuration only at window boundaries.
  // verilator lint_off UNUSEDSIGNAL
  session_config_t                   session_sample;  // the enable bit is a static check
  // verilator lint_on UNUSEDSIGNAL
  logic            [ RATE_WIDTH-1:0] session_rate_w1;
  logic            [ RATE_WIDTH-1:0] session_rate_w2;
  logic            [BURST_WIDTH-1:0] session_burst_w1;
  logic            [BURST_WIDTH-1:0] session_burst_w2;
  logic            [BURST_WIDTH-1:0] session_burst_w3;
  logic            [BURST_WIDTH-1:0] session_burst_w4;
  logic            [ RATE_WIDTH-1:0] account_rate_w3;

  assign session_sample = regs_all_session_q[ingress_kill_session_q[SESSION_INDEX_WIDTH-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_rate_w1  <= '0;
      session_burst_w1 <= '0;
    end else if (phase_one_hot_q[0]) begin
      session_rate_w1  <= session_sample.rate;
      session_burst_w1 <= session_sample.burst;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_rate_w2  <= '0;
      session_burst_w2 <= '0;
      session_burst_w3 <= '0;
      session_burst_w4 <= '0;
      account_rate_w3  <= '0;
    end else if (phase_one_hot_q[PHASES-1]) begin
      session_rate_w2  <= session_rate_w1;
      session_burst_w2 <= session_burst_w1;
      session_burst_w3 <= session_burst_w2;
      session_burst_w4 <= session_burst_w3;
      account_rate_w3  <= tables_all_order_account_w2.rate;
    end
  end

  // SESSION BUCKETS
  // Written at L4 of each round, so the round after takes its level from the bypass below.
  logic [SESSIONS-1:0][TOD_WIDTH-1:0] session_time_q;
  logic [SESSIONS-1:0][TOKEN_WIDTH-1:0] session_level_q;

  // LAST SESSION TIME
  // At phase 0 of W+2 the orders of the three rounds before are in w3, w4 and w5 and not yet in
  // the bucket flops. The youngest of them on the same session gives the time, else the flops.
  lane_t [2:0] older_order;
  logic [2:0] older_match;
  logic [TOD_WIDTH-1:0] session_time;
  logic [TOD_WIDTH-1:0] session_time_w2;

  assign older_order = {ingress_all_order_w5, ingress_all_order_w4, ingress_all_order_w3};

  for (genvar age = 0; age < 3; age++) begin : g_older
    assign older_match[age] = touches_session(
        older_order[age]
    ) && older_order[age].session == ingress_all_order_w2.session;
  end

  always_comb begin
    session_time = session_time_q[ingress_all_order_w2.session[SESSION_INDEX_WIDTH-1:0]];
    for (int age = 2; age >= 0; age--) begin
      if (older_match[age]) session_time = older_order[age].tod;
    end
  end

  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASE_SESSION_TIME]) session_time_w2 <= session_time;
  end

  // ACCOUNT TIME
  // The round just before is not in the bucket time from the exposure tables, so its order is
  // taken from the w4 lane when it wrote its bucket on the same account.
  logic account_bypass;

  assign account_bypass = uses_buckets(
      ingress_all_order_w4
  ) && ingress_all_order_w4.account == ingress_all_order_w3.account;

  // ELAPSED TIME
  // The subtractor serves the session at phase 1 and the account at phase 2. A step backwards
  // refills nothing, and a long gap is clamped.
  logic account_elapsed;
  logic elapsed_load;
  logic [TOD_WIDTH-1:0] elapsed_minuend;
  logic [TOD_WIDTH-1:0] elapsed_subtrahend;
  logic [TOD_WIDTH-1:0] elapsed_full;
  logic [ELAPSED_WIDTH-1:0] elapsed_clamped;
  logic [ELAPSED_WIDTH-1:0] elapsed_q;

  assign account_elapsed = phase_one_hot_q[PHASE_SESSION_TREE];
  assign elapsed_load = phase_one_hot_q[PHASE_SESSION_ELAPSED] || account_elapsed;

  always_comb begin
    elapsed_minuend = ingress_all_order_w2.tod;
    elapsed_subtrahend = session_time_w2;
    if (account_elapsed) begin
      elapsed_minuend = ingress_all_order_w3.tod;
      elapsed_subtrahend = account_bypass ? ingress_all_order_w4.tod : expo_kill_bucket_time_w3;
    end
  end

  erd_prefix_add #(
      .WIDTH(TOD_WIDTH)
  ) u_elapsed (
      .a        (elapsed_minuend),
      .b        (~elapsed_subtrahend),
      .carry_in (1'b1),
      .sum      (elapsed_full),
      // Modular difference, so the carry out means nothing.
      // verilator lint_off PINCONNECTEMPTY
      .carry_out()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_comb begin
    elapsed_clamped = elapsed_full[ELAPSED_WIDTH-1:0];
    if (elapsed_full[TOD_WIDTH-1]) elapsed_clamped = '0;
    else if (elapsed_full[TOD_WIDTH-2:REFILL_WIDTH] != '0) elapsed_clamped = ELAPSED_CLAMP;
  end

  always_ff @(posedge clk) begin
    if (elapsed_load) elapsed_q <= elapsed_clamped;
  end

  // REFILL PRODUCT
  logic tree_load;
  logic [RATE_WIDTH-1:0] product_rate;
  logic [REFILL_WIDTH-1:0] refill;

  assign tree_load = phase_one_hot_q[PHASE_SESSION_TREE] || phase_one_hot_q[PHASE_ACCOUNT_TREE];
  assign product_rate = phase_one_hot_q[PHASE_ACCOUNT_TREE] ? account_rate_w3 : session_rate_w2;

  erd_refill_mul u_refill_mul (
      .clk    (clk),
      .load   (tree_load),
      .elapsed(elapsed_q),
      .rate   (product_rate),
      .refill (refill)
  );

  // REFILL CAPTURE
  // The account refill leaves at the end of L0 for the exposure loop. The session refill waits
  // for its round.
  logic [REFILL_WIDTH-1:0] session_refill_w3;
  logic [REFILL_WIDTH-1:0] session_refill_w4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_expo_refill_l1 <= '0;
    end else if (phase_one_hot_q[PHASE_ACCOUNT_REFILL]) begin
      kill_expo_refill_l1 <= uses_buckets(ingress_all_order_w4) ? refill : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_refill_w3 <= '0;
      session_refill_w4 <= '0;
    end else begin
      if (phase_one_hot_q[PHASE_ACCOUNT_TREE]) begin
        session_refill_w3 <= touches_session(ingress_all_order_w2) ? refill : '0;
      end
      if (phase_one_hot_q[PHASES-1]) session_refill_w4 <= session_refill_w3;
    end
  end

  // LEVEL BEFORE THE ROUND
  // The flops hold every round up to W+2 at phase 3 of W+3. Round W+3 writes in L0 of this round
  // and comes through the bypass with its own decision.
  logic [TOKEN_WIDTH-1:0] level_flop_w3;
  logic [TOKEN_WIDTH-1:0] level_kept_l3;  // refilled and clamped
  logic [TOKEN_WIDTH-1:0] level_taken_l4;  // the same less one token
  logic [TOKEN_WIDTH-1:0] level_written_l4;
  logic round_take_l4;
  logic bypass_l0;
  logic [TOKEN_WIDTH-1:0] level_l1;

  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASES-1]) begin
      level_flop_w3 <= session_level_q[ingress_all_order_w3.session[SESSION_INDEX_WIDTH-1:0]];
    end
  end

  assign round_take_l4 = eval_kill_accept_l4 && takes_token(ingress_all_order_w5);
  assign level_written_l4 = round_take_l4 ? level_taken_l4 : level_kept_l3;
  assign bypass_l0 = touches_session(
      ingress_all_order_w5
  ) && ingress_all_order_w5.session == ingress_all_order_w4.session;

  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASE_L0]) level_l1 <= bypass_l0 ? level_written_l4 : level_flop_w3;
  end

  // REFILL AND CLAMP, L1 AND L2
  // Refilling at every order is exact because min(min(x + a, B) + b, B) = min(x + a + b, B).
  logic [LEVEL_SUM_WIDTH-1:0] level_sum;
  logic [LEVEL_SUM_WIDTH-1:0] level_sum_l2;
  logic [LEVEL_SUM_WIDTH-1:0] level_cap_l2;
  logic [TOKEN_WIDTH-1:0] level_kept;
  logic level_short;

  assign level_sum = LEVEL_SUM_WIDTH'(level_l1) + LEVEL_SUM_WIDTH'(session_refill_w4);

  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASE_L1]) level_sum_l2 <= level_sum;
  end

  assign level_cap_l2 = LEVEL_SUM_WIDTH'({session_burst_w4, TOKEN_FRACTION_WIDTH'(0)});
  assign level_kept = level_sum_l2 > level_cap_l2 ? level_cap_l2[TOKEN_WIDTH-1:0]
                                                  : level_sum_l2[TOKEN_WIDTH-1:0];
  assign level_short = level_kept[TOKEN_WIDTH-1:TOKEN_FRACTION_WIDTH] == '0;

  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASE_L2]) level_kept_l3 <= level_kept;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_eval_session_rate_l3 <= 1'b0;
    end else if (phase_one_hot_q[PHASE_L2]) begin
      kill_eval_session_rate_l3 <= touches_session(ingress_all_order_w4) &&
          takes_token(ingress_all_order_w4) && level_short;
    end
  end

  // TOKEN, L3
  // An accepted order passed the rate check, so the whole-token part is at least one when it is
  // taken.
  always_ff @(posedge clk) begin
    if (phase_one_hot_q[PHASE_L3]) begin
      level_taken_l4 <= {
        level_kept_l3[TOKEN_WIDTH-1:TOKEN_FRACTION_WIDTH] - WHOLE_TOKEN_WIDTH'(1),
        level_kept_l3[TOKEN_FRACTION_WIDTH-1:0]
      };
    end
  end

  // WRITE BACK, L4
  // Every order that writes its bucket writes time and level, and only an accepted one takes a
  // token.
  logic write_l4;
  logic [SESSION_INDEX_WIDTH-1:0] write_session_l4;

  assign write_l4 = phase_one_hot_q[PHASE_L0] && touches_session(ingress_all_order_w5);
  assign write_session_l4 = ingress_all_order_w5.session[SESSION_INDEX_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_time_q  <= '0;
      session_level_q <= '0;
    end else begin
      for (int session = 0; session < SESSIONS; session++) begin
        if (write_l4 && write_session_l4 == SESSION_INDEX_WIDTH'(session)) begin
          session_time_q[session]  <= ingress_all_order_w5.tod;
          session_level_q[session] <= level_written_l4;
        end
      end
    end
  end

endmodule
