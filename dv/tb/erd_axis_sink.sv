module erd_axis_sink #(
    parameter int unsigned WIDTH = 256
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             tvalid,
    output logic             tready,
    input  logic [WIDTH-1:0] tdata,
    input  logic             tlast
);
  import erd_tb_pkg::*;

  // KNOBS
  int unsigned ready_percent = 100;
  bit stall;  // hold tready low
  int unsigned burst_stall_percent;  // chance per cycle to start a stall burst
  int unsigned burst_stall_max = 32;  // longest stall burst in cycles

  // MEASUREMENTS
  longint unsigned beats;
  longint unsigned stalled_beats;  // cycles with tvalid high and tready low
  int unsigned burst_left;

  function automatic void always_ready();
    ready_percent = 100;
    stall = 1'b0;
    burst_stall_percent = 0;
    burst_left = 0;
  endfunction

  initial begin
    tready = 1'b0;
    beats = 0;
    stalled_beats = 0;
    burst_left = 0;
    forever begin
      @(posedge clk);
      if (tvalid && tready) beats++;
      if (tvalid && !tready) stalled_beats++;

      if (burst_left != 0) burst_left--;
      else if (burst_stall_percent != 0 && $urandom_range(99) < burst_stall_percent)
        burst_left = $urandom_range(burst_stall_max, 1);

      tready <= !stall && burst_left == 0 && $urandom_range(99) < ready_percent;
    end
  end

  // tdata and tlast are checked by the scoreboard
  wire unused_ok = &{1'b0, rst_n, tdata, tlast};

endmodule
