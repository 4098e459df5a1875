// ASAP7 flop with asynchronous reset and set for the Verilator runs, written with nonblocking
// assignments in place of the library's altos_dff_sr_0 table (see DFFHQx4_ASAP7_75t_R.v).
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  // Set wins over reset, as in the library table. The table's release of SETN while RESETN is low
  // is left out, because synthesis ties one of the two pins high.
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;

endmodule
