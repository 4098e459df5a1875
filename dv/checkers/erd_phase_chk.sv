// Every unit's local phase ring counts in step with the ingress phase.
module erd_phase_chk
  import erd_pkg::*;
#(
    parameter int COPIES = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [PHASE_WIDTH-1:0]                  ingress_phase,
    input logic [     COPIES-1:0][PHASE_WIDTH-1:0] unit_phase
);

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    a_in_step :
    assert property (@(posedge clk) disable iff (!rst_n) unit_phase[copy] == ingress_phase)
    else $error("phase copy %0d is %0d, ingress phase %0d", copy, unit_phase[copy], ingress_phase);
  end

endmodule
