// Timing wheel that releases each verdict a fixed number of cycles after the order's first beat.
module erd_verdict_wheel
  import erd_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic     [  CYCLE_STAMP_WIDTH-1:0] ingress_all_cycle_q,
    input  logic                               decide_wheel_valid_l5,
    input  logic     [  CYCLE_STAMP_WIDTH-1:0] decide_wheel_arrival_l5,
    input  verdict_t                           decide_wheel_verdict_l5,
    output logic                               verdict_valid,
    output logic                               verdict_accept,
    output logic     [       REASON_WIDTH-1:0] verdict_reason,
    output logic     [SESSION_FIELD_WIDTH-1:0] verdict_session,
    output logic     [         COID_WIDTH-1:0] verdict_client_order_id,
    output logic     [     SEQUENCE_WIDTH-1:0] verdict_sequence
);

  // The wheel is a ring of VERDICT_LATENCY cycle positions addressed by the arrival stamp, whose
  // top bit is the wrap bit (High-Performance Superscalar CPU: Microarchitecture Analysis and
  // Design, section 9.3). At most one order starts per window, so a slot per window is enough and
  // keeps the whole stamp to match the phase and the lap.
  localparam int unsigned SLOTS = VERDICT_LATENCY / PHASES;
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);

  if (CYCLE_STAMP_WIDTH != PHASE_WIDTH + SLOT_WIDTH + 1 || SLOTS * PHASES != VERDICT_LATENCY ||
      (1 << PHASE_WIDTH) != PHASES) begin : g_stamp_check
    $error("erd_verdict_wheel: the cycle stamp must span two laps of the wheel");
  end

  logic     [            SLOTS-1:0]                        slot_valid_q;
  logic     [            SLOTS-1:0][CYCLE_STAMP_WIDTH-1:0] slot_stamp_q;
  verdict_t [            SLOTS-1:0]                        slot_verdict_q;

  logic     [       SLOT_WIDTH-1:0]                        write_slot;
  logic     [CYCLE_STAMP_WIDTH-1:0]                        release_stamp;
  logic     [       SLOT_WIDTH-1:0]                        release_slot;
  logic                                                    release_due;
  verdict_t                                                verdict_q;

  // WRITE AND RELEASE POINTERS
  // The output is registered, so the release looks for the order whose stamp is due next cycle.
  assign write_slot = decide_wheel_arrival_l5[PHASE_WIDTH+:SLOT_WIDTH];
  assign release_stamp = ingress_all_cycle_q + CYCLE_STAMP_WIDTH'(1)
                       - CYCLE_STAMP_WIDTH'(VERDICT_LATENCY);
  assign release_slot = release_stamp[PHASE_WIDTH+:SLOT_WIDTH];
  assign release_due = slot_valid_q[release_slot] && slot_stamp_q[release_slot] == release_stamp;

  // SLOTS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic slot_write;
    logic slot_release;

    assign slot_write   = decide_wheel_valid_l5 && write_slot == SLOT_WIDTH'(slot);
    assign slot_release = release_due && release_slot == SLOT_WIDTH'(slot);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) slot_valid_q[slot] <= 1'b0;
      else if (slot_write) slot_valid_q[slot] <= 1'b1;
      else if (slot_release) slot_valid_q[slot] <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (slot_write) slot_stamp_q[slot] <= decide_wheel_arrival_l5;
      if (slot_write) slot_verdict_q[slot] <= decide_wheel_verdict_l5;
    end
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) verdict_valid <= 1'b0;
    else verdict_valid <= release_due;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) verdict_q <= '0;
    else if (release_due) verdict_q <= slot_verdict_q[release_slot];
  end

  assign verdict_accept          = verdict_q.accept;
  assign verdict_reason          = verdict_q.reason;
  assign verdict_session         = verdict_q.session;
  assign verdict_client_order_id = verdict_q.client_order_id;
  assign verdict_sequence        = verdict_q.sequence_number;

endmodule
