module erd_axil_master
  import erd_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    output logic                      awvalid,
    input  logic                      awready,
    output logic [REG_ADDR_WIDTH-1:0] awaddr,
    output logic                      wvalid,
    input  logic                      wready,
    output logic [              31:0] wdata,
    output logic [               3:0] wstrb,
    input  logic                      bvalid,
    output logic                      bready,
    input  logic [               1:0] bresp,
    output logic                      arvalid,
    input  logic                      arready,
    output logic [REG_ADDR_WIDTH-1:0] araddr,
    input  logic                      rvalid,
    output logic                      rready,
    input  logic [              31:0] rdata,
    input  logic [               1:0] rresp
);
  import erd_tb_pkg::*;

  // KNOBS
  int unsigned max_skew;  // random delay of aw or w, in cycles
  int unsigned response_ready_percent = 100;
  bit random_strobes;  // wstrb is ignored by the gate, so any pattern must work
  int aw_delay_fixed = -1;  // delay of aw in cycles when not negative, in place of the skew
  int w_delay_fixed = -1;

  bit write_busy;
  bit read_busy;
  int unsigned reset_count;  // a reset abandons the transfers in flight

  // Every task drives its first valid for the cycle that begins at the edge it was called at.
  task automatic write(input logic [REG_ADDR_WIDTH-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp, output longint unsigned accepted);
    int unsigned aw_delay;
    int unsigned w_delay;
    bit aw_done;
    bit w_done;
    int unsigned resets;

    // A transfer starts only out of reset, so that its valid never meets the clean-up of one that
    // a reset cut short in the same time step.
    while (write_busy || !rst_n) @(posedge clk);
    write_busy = 1'b1;
    resets = reset_count;
    aw_delay = max_skew == 0 ? 0 : $urandom_range(max_skew);
    w_delay = max_skew == 0 ? 0 : $urandom_range(max_skew);
    if (aw_delay_fixed >= 0) aw_delay = aw_delay_fixed;
    if (w_delay_fixed >= 0) w_delay = w_delay_fixed;
    aw_done = 1'b0;
    w_done = 1'b0;
    resp = 2'bxx;
    accepted = 0;

    awaddr <= addr;
    wdata  <= data;
    wstrb  <= random_strobes ? 4'($urandom) : 4'hf;
    if (aw_delay == 0) awvalid <= 1'b1;
    if (w_delay == 0) wvalid <= 1'b1;

    // ADDRESS AND DATA
    while (!(aw_done && w_done) && resets == reset_count) begin
      @(posedge clk);
      if (resets != reset_count) break;
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (aw_done && w_done) accepted = cycle;
      if (aw_delay != 0) begin
        aw_delay--;
        if (aw_delay == 0) awvalid <= 1'b1;
      end
      if (w_delay != 0) begin
        w_delay--;
        if (w_delay == 0) wvalid <= 1'b1;
      end
    end

    // RESPONSE
    bready <= response_ready_percent >= 100 || $urandom_range(99) < response_ready_percent;
    while (resets == reset_count) begin
      @(posedge clk);
      if (resets != reset_count) break;
      if (bvalid && bready) begin
        resp = bresp;
        bready <= 1'b0;
        break;
      end
      bready <= response_ready_percent >= 100 || $urandom_range(99) < response_ready_percent;
    end
    if (resets != reset_count) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
    end
    write_busy = 1'b0;
  endtask

  task automatic read(input logic [REG_ADDR_WIDTH-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned resets;

    while (read_busy || !rst_n) @(posedge clk);
    read_busy = 1'b1;
    resets = reset_count;
    data = 'x;
    resp = 2'bxx;

    araddr  <= addr;
    arvalid <= 1'b1;
    while (resets == reset_count) begin
      @(posedge clk);
      if (resets != reset_count) break;
      if (arvalid && arready) begin
        arvalid <= 1'b0;
        break;
      end
    end

    rready <= response_ready_percent >= 100 || $urandom_range(99) < response_ready_percent;
    while (resets == reset_count) begin
      @(posedge clk);
      if (resets != reset_count) break;
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        rready <= 1'b0;
        break;
      end
      rready <= response_ready_percent >= 100 || $urandom_range(99) < response_ready_percent;
    end
    if (resets != reset_count) begin
      arvalid <= 1'b0;
      rready  <= 1'b0;
    end
    read_busy = 1'b0;
  endtask

  // RESET
  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
    reset_count = 0;
  end

  initial
    forever begin
      @(negedge rst_n);
      reset_count++;
    end

endmodule
