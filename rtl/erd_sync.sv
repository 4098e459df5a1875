// Two-flop synchronizer for a level signal.
module erd_sync #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  (* keep *)logic [WIDTH-1:0] capture_q;
  (* keep *)logic [WIDTH-1:0] stable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= RESET_VALUE;
      stable_q  <= RESET_VALUE;
    end else begin
      capture_q <= async_in;
      stable_q  <= capture_q;
    end
  end

  assign sync_out = stable_q;

endmodule
