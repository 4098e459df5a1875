// Reset synchronizer with asynchronous assertion and synchronous release.
module erd_reset_sync (
    input  logic clk,
    input  logic async_rst_n,
    output logic sync_rst_n
);

  (* keep *)logic capture_q;
  (* keep *)logic release_q;

  always_ff @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      capture_q <= 1'b0;
      release_q <= 1'b0;
    end else begin
      capture_q <= 1'b1;
      release_q <= capture_q;
    end
  end

  assign sync_rst_n = release_q;

endmodule
