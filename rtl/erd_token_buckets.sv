// Token bucket refills before the loop and the session buckets in the apply sub-slot.
module erd_token_buckets
  import erd_pkg::*;
#(
    localparam int REFILL_WIDTH = TOKEN_WIDTH + 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] ingress_all_phase_q,

    // The refills read only keys, times and error flags of the lanes.
    // verilator lint_off UNUSEDSIGNAL
    input  lane_t                                     ingress_all_order_w2,
    input  lane_t                                     ingress_all_order_w3,
    input  lane_t                                     ingress_all_order_w4,
    input  lane_t                                     ingress_all_order_w5,
    input  session_config_t [           SESSIONS-1:0] regs_all_session_q,
    input  account_row_t                              tables_all_order_account_w2,
    input  logic            [SESSION_FIELD_WIDTH-1:0] ingress_kill_session_q,
    input  lane_t                                     eval_all_apply_event_a0,
    input  lane_t                                     eval_all_apply_event_a1,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [          TOD_WIDTH-1:0] expo_kill_bucket_time_w3,
    output logic            [       REFILL_WIDTH-1:0] kill_expo_refill_w4,

    input  logic eval_all_apply_valid_a0,
    input  logic eval_all_apply_report_a0,
    input  logic eval_all_apply_valid_a1,
    input  logic eval_all_apply_report_a1,
    input  logic eval_all_apply_accept_a1,
    output logic kill_eval_session_rate_a1
);

  localparam int PRODUCT_WIDTH = TOD_WIDTH + RATE_WIDTH;
  localparam int PRODUCT_STAGES = 3;
  localparam int LEVEL_SUM_WIDTH = TOKEN_WIDTH + 2;
  localparam int WHOLE_TOKEN_WIDTH = TOKEN_WIDTH - TOKEN_FRACTION_WIDTH;

  localparam logic [PHASE_WIDTH-1:0] PHASE_SAMPLE = 2'd0;  // config in W+1, session time in W+2
  localparam logic [PHASE_WIDTH-1:0] PHASE_ACCOUNT_PRODUCT = 2'd0;  // W+3
  localparam logic [PHASE_WIDTH-1:0] PHASE_SESSION_PRODUCT = 2'd1;  // W+2
  localparam logic [PHASE_WIDTH-1:0] PHASE_SESSION_CAPTURE = 2'd0;  // W+3
  localparam logic [PHASE_WIDTH-1:0] PHASE_WINDOW_LAST = 2'd3;

  // LANE HELPERS
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic writes_bucket(lane_t lane);
    return lane.kind == EVENT_ORDER && !lane.framing_error && !lane.bad_field;
  endfunction

  function automatic logic session_in_range(lane_t lane);
    return lane.session < SESSION_FIELD_WIDTH'(SESSIONS);
  endfunction

  function automatic logic takes_token(lane_t lane);
    return lane.event_type == ORDER_NEW || lane.event_type == ORDER_REPLACE;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [REFILL_WIDTH-1:0] saturate(logic [PRODUCT_WIDTH-1:0] product,
                                                       logic backwards);
    if (backwards) return '0;
    if (product[PRODUCT_WIDTH-1:REFILL_WIDTH] != '0) return '1;
    return product[REFILL_WIDTH-1:0];
  endfunction

  logic window_end;
  bucket_t [SESSIONS-1:0] session_bucket_q;

  assign window_end = ingress_all_phase_q == PHASE_WINDOW_LAST;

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
    end else if (ingress_all_phase_q == PHASE_SAMPLE) begin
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
    end else if (window_end) begin
      session_rate_w2  <= session_rate_w1;
      session_burst_w2 <= session_burst_w1;
      session_burst_w3 <= session_burst_w2;
      session_burst_w4 <= session_burst_w3;
      account_rate_w3  <= tables_all_order_account_w2.rate;
    end
  end

  // LAST BUCKET TIME
  // Orders of the three windows before W are not in the state read at W+2 yet. The youngest of them
  // on the same bucket gives the time, else the bucket itself.
  logic [2:0] older_writes;
  logic [2:0] session_match;
  logic [2:0] account_match;
  logic [SESSION_INDEX_WIDTH-1:0] session_w2;
  logic [TOD_WIDTH-1:0] session_time;
  logic [TOD_WIDTH-1:0] session_time_q;
  logic [TOD_WIDTH-1:0] account_time;
  logic [TOD_WIDTH-1:0] account_time_w3;
  logic account_match_w3;
  lane_t [2:0] older_order;

  assign older_order = {ingress_all_order_w5, ingress_all_order_w4, ingress_all_order_w3};

  assign session_w2  = ingress_all_order_w2.session[SESSION_INDEX_WIDTH-1:0];

  for (genvar age = 0; age < 3; age++) begin : g_older
    assign older_writes[age] = writes_bucket(older_order[age]);
    assign session_match[age] = older_writes[age]
        && older_order[age].session == ingress_all_order_w2.session;
    assign account_match[age] = older_writes[age]
        && older_order[age].account == ingress_all_order_w2.account;
  end

  always_comb begin
    session_time = session_bucket_q[session_w2].bucket_time;
    account_time = '0;
    for (int age = 2; age >= 0; age--) begin
      if (session_match[age]) session_time = older_order[age].tod;
      if (account_match[age]) account_time = older_order[age].tod;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_all_phase_q == PHASE_SAMPLE) session_time_q <= session_time;
    if (window_end) account_time_w3 <= account_time;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) account_match_w3 <= 1'b0;
    else if (window_end) account_match_w3 <= account_match != '0;
  end

  // ELAPSED TIME
  // The account time comes from the array only at W+3, so the account subtraction feeds the
  // multiplier in the same cycle. That input stage is the longest path of this unit.
  logic account_product;
  logic [TOD_WIDTH-1:0] elapsed_minuend;
  logic [TOD_WIDTH-1:0] elapsed_subtrahend;
  logic [TOD_WIDTH-1:0] elapsed;

  assign account_product = ingress_all_phase_q == PHASE_ACCOUNT_PRODUCT;
  assign elapsed_minuend = account_product ? ingress_all_order_w3.tod : ingress_all_order_w2.tod;

  always_comb begin
    elapsed_subtrahend = session_time_q;
    if (account_product) begin
      elapsed_subtrahend = account_match_w3 ? account_time_w3 : expo_kill_bucket_time_w3;
    end
  end

  erd_prefix_add #(
      .WIDTH(TOD_WIDTH)
  ) u_elapsed (
      .a        (elapsed_minuend),
      .b        (~elapsed_subtrahend),
      .carry_in (1'b1),
      .sum      (elapsed),
      // Modular difference, so the carry out means nothing.
      // verilator lint_off PINCONNECTEMPTY
      .carry_out()
      // verilator lint_on PINCONNECTEMPTY
  );

  // REFILL PRODUCT
  // One multiplier serves both buckets: the session product enters at phase 1 of W+2 and is taken
  // at phase 0 of W+3, the account product enters at phase 0 of W+3 and is taken at phase 3.
  logic product_in_valid;
  logic [RATE_WIDTH-1:0] product_rate;
  logic product_out_valid;
  logic [PRODUCT_WIDTH-1:0] product;
  logic [PRODUCT_STAGES-1:0] backwards_q;  // elapsed time with its top bit set, per stage
  logic [REFILL_WIDTH-1:0] refill;
  logic [REFILL_WIDTH-1:0] session_refill_w3;
  logic [REFILL_WIDTH-1:0] session_refill_w4;

  always_comb begin
    product_in_valid = 1'b0;
    product_rate = session_rate_w2;
    if (account_product) begin
      product_in_valid = writes_bucket(ingress_all_order_w3);
      product_rate = account_rate_w3;
    end else if (ingress_all_phase_q == PHASE_SESSION_PRODUCT) begin
      product_in_valid = writes_bucket(ingress_all_order_w2) &&
          session_in_range(ingress_all_order_w2);
    end
  end

  erd_booth_mul #(
      .A_WIDTH (TOD_WIDTH),
      .B_WIDTH (RATE_WIDTH),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .STAGES  (PRODUCT_STAGES)
  ) u_refill_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (product_in_valid),
      .in_a       (elapsed),
      .in_b       (product_rate),
      .out_valid  (product_out_valid),
      .out_product(product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) backwards_q <= '0;
    else backwards_q <= {backwards_q[PRODUCT_STAGES-2:0], elapsed[TOD_WIDTH-1]};
  end

  assign refill = saturate(product, backwards_q[PRODUCT_STAGES-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_refill_w3 <= '0;
    end else if (ingress_all_phase_q == PHASE_SESSION_CAPTURE) begin
      session_refill_w3 <= product_out_valid ? refill : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_refill_w4   <= '0;
      kill_expo_refill_w4 <= '0;
    end else if (window_end) begin
      session_refill_w4   <= session_refill_w3;
      kill_expo_refill_w4 <= product_out_valid ? refill : '0;
    end
  end

  // APPLY A0
  // The bucket flops are written at the end of a1, so the sub-slot just before is already in them.
  logic apply_order_a0;
  logic apply_bucket_a0;
  logic apply_range_a0;
  logic apply_touch_a0;
  logic [SESSION_INDEX_WIDTH-1:0] apply_session_a0;
  logic [TOKEN_WIDTH-1:0] level_a0;
  logic [LEVEL_SUM_WIDTH-1:0] level_sum_a0;
  logic [LEVEL_SUM_WIDTH-1:0] level_cap_a0;
  logic [TOKEN_WIDTH-1:0] level_refilled_a0;
  logic level_short_a0;
  logic [TOKEN_WIDTH-1:0] level_refilled_a1;

  assign apply_order_a0 = eval_all_apply_valid_a0 && !eval_all_apply_report_a0;
  assign apply_bucket_a0 = writes_bucket(eval_all_apply_event_a0);
  assign apply_range_a0 = session_in_range(eval_all_apply_event_a0);
  assign apply_touch_a0 = apply_order_a0 && apply_bucket_a0 && apply_range_a0;
  assign apply_session_a0 = eval_all_apply_event_a0.session[SESSION_INDEX_WIDTH-1:0];
  assign level_a0 = session_bucket_q[apply_session_a0].bucket_level;

  assign level_sum_a0 = LEVEL_SUM_WIDTH'(level_a0) + LEVEL_SUM_WIDTH'(session_refill_w4);
  assign level_cap_a0 = LEVEL_SUM_WIDTH'({session_burst_w4, TOKEN_FRACTION_WIDTH'(0)});
  assign level_refilled_a0 = level_sum_a0 > level_cap_a0 ? level_cap_a0[TOKEN_WIDTH-1:0]
                                                         : level_sum_a0[TOKEN_WIDTH-1:0];
  assign level_short_a0 = level_refilled_a0[TOKEN_WIDTH-1:TOKEN_FRACTION_WIDTH] == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_eval_session_rate_a1 <= 1'b0;
    end else begin
      kill_eval_session_rate_a1 <= apply_touch_a0 && takes_token(eval_all_apply_event_a0) &&
          level_short_a0;
    end
  end

  always_ff @(posedge clk) begin
    if (apply_touch_a0) level_refilled_a1 <= level_refilled_a0;
  end

  // APPLY A1
  // An accepted order passed the rate check, so the whole-token part is at least one here.
  logic apply_order_a1;
  logic apply_bucket_a1;
  logic apply_range_a1;
  logic apply_touch_a1;
  logic apply_take_a1;
  logic [SESSION_INDEX_WIDTH-1:0] apply_session_a1;
  bucket_t bucket_written_a1;

  assign apply_order_a1 = eval_all_apply_valid_a1 && !eval_all_apply_report_a1;
  assign apply_bucket_a1 = writes_bucket(eval_all_apply_event_a1);
  assign apply_range_a1 = session_in_range(eval_all_apply_event_a1);
  assign apply_touch_a1 = apply_order_a1 && apply_bucket_a1 && apply_range_a1;
  assign apply_take_a1 = eval_all_apply_accept_a1 && takes_token(eval_all_apply_event_a1);
  assign apply_session_a1 = eval_all_apply_event_a1.session[SESSION_INDEX_WIDTH-1:0];

  always_comb begin
    bucket_written_a1.bucket_time  = eval_all_apply_event_a1.tod;
    bucket_written_a1.bucket_level = level_refilled_a1;
    if (apply_take_a1) begin
      bucket_written_a1.bucket_level[TOKEN_WIDTH-1:TOKEN_FRACTION_WIDTH] =
          level_refilled_a1[TOKEN_WIDTH-1:TOKEN_FRACTION_WIDTH] - WHOLE_TOKEN_WIDTH'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_bucket_q <= '0;
    end else begin
      for (int session = 0; session < SESSIONS; session++) begin
        if (apply_touch_a1 && apply_session_a1 == SESSION_INDEX_WIDTH'(session)) begin
          session_bucket_q[session] <= bucket_written_a1;
        end
      end
    end
  end

endmodule
