// Flop chains of the netlist's cells, checked to move one stage per clock edge in Verilator.
`timescale 1ns / 1ps

module erd_gls_flop_chain;

  localparam int unsigned STAGES = 4;
  localparam int unsigned RESET_CYCLES = 2;
  localparam int unsigned PULSE_CYCLE = 4;
  localparam int unsigned CYCLES = PULSE_CYCLE + STAGES + 4;

  // CLOCK AND RESET
  // Inputs change at the falling edge and are judged there, away from the rising edge. rst_n starts
  // high so that the flops see it fall.
  reg clk;
  reg rst_n;
  reg pulse;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // CHAINS
  // The reset flops pass through an inverter each, as synthesis leaves their QN.
  wire tie_high = 1'b1;
  wire [STAGES:0] plain_q;
  wire [STAGES:0] reset_q;
  wire [STAGES-1:0] reset_qn;

  assign plain_q[0] = pulse;
  assign reset_q[0] = pulse;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    DFFHQx4_ASAP7_75t_R u_plain (
        .CLK(clk),
        .D  (plain_q[stage]),
        .Q  (plain_q[stage+1])
    );

    DFFASRHQNx1_ASAP7_75t_R u_reset (
        .CLK   (clk),
        .D     (reset_q[stage]),
        .QN    (reset_qn[stage]),
        .RESETN(rst_n),
        .SETN  (tie_high)
    );

    INVx1_ASAP7_75t_R u_invert (
        .A(reset_qn[stage]),
        .Y(reset_q[stage+1])
    );
  end

  // RESET SYNCHRONIZER
  wire capture_qn;
  wire capture_q;
  wire release_qn;
  wire release_q;

  DFFASRHQNx1_ASAP7_75t_R u_capture (
      .CLK   (clk),
      .D     (tie_high),
      .QN    (capture_qn),
      .RESETN(rst_n),
      .SETN  (tie_high)
  );

  INVx1_ASAP7_75t_R u_capture_invert (
      .A(capture_qn),
      .Y(capture_q)
  );

  DFFASRHQNx1_ASAP7_75t_R u_release (
      .CLK   (clk),
      .D     (capture_q),
      .QN    (release_qn),
      .RESETN(rst_n),
      .SETN  (tie_high)
  );

  INVx1_ASAP7_75t_R u_release_invert (
      .A(release_qn),
      .Y(release_q)
  );

  // CHECKS
  // Edge n is the n-th rising edge after rst_n rises.
  integer errors = 0;

  initial begin
    pulse = 1'b0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    if (capture_q !== 1'b0 || release_q !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR synchronizer %b%b in reset", capture_q, release_q);
    end
    rst_n = 1'b1;

    for (int unsigned edge_count = 1; edge_count <= CYCLES; edge_count++) begin
      pulse = edge_count == PULSE_CYCLE;
      @(negedge clk);
      if (release_q !== (edge_count >= 2)) begin
        errors = errors + 1;
        $display("ERROR edge %0d: synchronizer released %b", edge_count, release_q);
      end
      for (int unsigned stage = 1; stage <= STAGES; stage++) begin
        if (plain_q[stage] !== (edge_count == PULSE_CYCLE + stage - 1)
            || reset_q[stage] !== (edge_count == PULSE_CYCLE + stage - 1)) begin
          errors = errors + 1;
          $display("ERROR edge %0d: stage %0d holds %b and %b", edge_count, stage, plain_q[stage],
                   reset_q[stage]);
        end
      end
    end

    if (errors == 0) $display("GLS FLOPS PASSED");
    else $display("GLS FLOPS FAILED with %0d errors", errors);
    $finish;
  end

endmodule
