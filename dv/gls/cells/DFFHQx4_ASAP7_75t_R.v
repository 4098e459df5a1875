// ASAP7 flop for the Verilator runs, written with a nonblocking assignment. Verilator lowers the
// library's altos_dff table to blocking writes in one clocked block, in whatever order it picks
// for the instances, so a flop can take the value its neighbour has just stored in the same edge.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
