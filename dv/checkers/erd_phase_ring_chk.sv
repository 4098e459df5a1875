// The one-hot and binary outputs of a phase ring name the same phase.
module erd_phase_ring_chk
  import erd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [PHASE_WIDTH-1:0] phase_q,
    input logic [     PHASES-1:0] phase_one_hot_q
);

  a_one_hot_matches :
  assert property (@(posedge clk) disable iff (!rst_n) phase_one_hot_q == PHASES'(1) << phase_q);

endmodule
