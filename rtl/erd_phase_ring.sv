// Local copy of the window phase, kept by each unit from the shared reset.
module erd_phase_ring
  import erd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    output logic [PHASE_WIDTH-1:0] phase_q,
    output logic [     PHASES-1:0] phase_one_hot_q
);

  // Every copy leaves the same synchronized reset in the same cycle, so all of them count in step
  // with the ingress phase and no phase net has to cross a unit boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q         <= '0;
      phase_one_hot_q <= PHASES'(1);
    end else begin
      phase_q         <= phase_q + 1'b1;
      phase_one_hot_q <= {phase_one_hot_q[PHASES-2:0], phase_one_hot_q[PHASES-1]};
    end
  end

endmodule
