module erd_formal_reset
  import erd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    output logic              started_q = 1'b0,
    output logic              checking,
    output logic [PHASES-1:0] phase_q
);

  // RESET
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  assign checking = started_q && rst_n;

  // PHASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= PHASES'(1);
    else phase_q <= {phase_q[PHASES-2:0], phase_q[PHASES-1]};
  end

endmodule
