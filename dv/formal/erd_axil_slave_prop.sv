module erd_axil_slave_prop #(
    parameter int unsigned ADDR_WIDTH = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axil_awvalid,
    input logic [ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic                  s_axil_wvalid,
    input logic [          31:0] s_axil_wdata,
    input logic [           3:0] s_axil_wstrb,
    input logic                  s_axil_bready,
    input logic                  s_axil_arvalid,
    input logic [ADDR_WIDTH-1:0] s_axil_araddr,
    input logic                  s_axil_rready,
    input logic                  write_done,
    input logic                  write_error,
    input logic                  read_done,
    input logic [          31:0] read_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_bvalid;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arready;
  logic                  s_axil_rvalid;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  write_valid;
  logic [ADDR_WIDTH-1:0] write_address;
  logic [          31:0] write_data;
  logic                  write_valid_next;
  logic [ADDR_WIDTH-1:0] write_address_next;
  logic [          31:0] write_data_next;
  logic                  read_valid;
  logic [ADDR_WIDTH-1:0] read_address;

  erd_axil_slave #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_axil_slave (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .write_valid       (write_valid),
      .write_address     (write_address),
      .write_data        (write_data),
      .write_done        (write_done),
      .write_error       (write_error),
      .write_valid_next  (write_valid_next),
      .write_address_next(write_address_next),
      .write_data_next   (write_data_next),
      .read_valid        (read_valid),
      .read_address      (read_address),
      .read_done         (read_done),
      .read_data         (read_data)
  );

  // RESET
  logic started_q;
  logic checking;

  erd_formal_reset u_reset (
      .clk      (clk),
      .rst_n    (rst_n),
      .started_q(started_q),
      .checking (checking),
      .phase_q  ()
  );

  // HANDSHAKES
  logic address_fire;
  logic data_fire;
  logic response_fire;
  logic read_address_fire;
  logic read_data_fire;

  assign address_fire = s_axil_awvalid && s_axil_awready;
  assign data_fire = s_axil_wvalid && s_axil_wready;
  assign response_fire = s_axil_bvalid && s_axil_bready;
  assign read_address_fire = s_axil_arvalid && s_axil_arready;
  assign read_data_fire = s_axil_rvalid && s_axil_rready;

  // MASTER
  // A valid stays up with its payload until its handshake. The ready inputs are free.
  logic awvalid_q;
  logic wvalid_q;
  logic arvalid_q;
  logic [ADDR_WIDTH-1:0] awaddr_q;
  logic [31:0] wdata_q;
  logic [ADDR_WIDTH-1:0] araddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      arvalid_q <= 1'b0;
    end else begin
      awvalid_q <= s_axil_awvalid && !s_axil_awready;
      wvalid_q  <= s_axil_wvalid && !s_axil_wready;
      arvalid_q <= s_axil_arvalid && !s_axil_arready;
    end
  end

  always_ff @(posedge clk) begin
    awaddr_q <= s_axil_awaddr;
    wdata_q  <= s_axil_wdata;
    araddr_q <= s_axil_araddr;
  end

  always_comb begin
    if (checking && awvalid_q) assume (s_axil_awvalid && s_axil_awaddr == awaddr_q);
    if (checking && wvalid_q) assume (s_axil_wvalid && s_axil_wdata == wdata_q);
    if (checking && arvalid_q) assume (s_axil_arvalid && s_axil_araddr == araddr_q);
  end

  // WRITE REQUESTS
  // The open counts are requests handshaked and not yet answered. The request is whole once both
  // counts are one. Each request is passed on once, answered by the register side once, and
  // answered to the master once.
  logic [1:0] addresses_open_q;
  logic [1:0] data_open_q;
  logic write_issued_q;
  logic write_answered_q;
  logic [ADDR_WIDTH-1:0] request_address_q;
  logic [31:0] request_data_q;
  logic [1:0] expect_bresp_q;
  logic write_whole;

  assign write_whole = addresses_open_q == 2'd1 && data_open_q == 2'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addresses_open_q <= '0;
      data_open_q      <= '0;
      write_issued_q   <= 1'b0;
      write_answered_q <= 1'b0;
      expect_bresp_q   <= RESP_OKAY;
    end else begin
      addresses_open_q <= addresses_open_q + 2'(address_fire) - 2'(response_fire);
      data_open_q      <= data_open_q + 2'(data_fire) - 2'(response_fire);
      if (write_valid) write_issued_q <= 1'b1;
      else if (response_fire) write_issued_q <= 1'b0;
      if (write_done) begin
        write_answered_q <= 1'b1;
        expect_bresp_q   <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (response_fire) begin
        write_answered_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (address_fire) request_address_q <= s_axil_awaddr;
    if (data_fire) request_data_q <= s_axil_wdata;
  end

  // The register side answers an issued write once, in its write_valid cycle or later.
  always_comb begin
    if (checking && write_done) assume ((write_valid || write_issued_q) && !write_answered_q);
  end

  // READ REQUESTS
  logic [1:0] reads_open_q;
  logic read_issued_q;
  logic read_answered_q;
  logic [ADDR_WIDTH-1:0] request_read_address_q;
  logic [31:0] expect_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q    <= '0;
      read_issued_q   <= 1'b0;
      read_answered_q <= 1'b0;
    end else begin
      reads_open_q <= reads_open_q + 2'(read_address_fire) - 2'(read_data_fire);
      if (read_valid) read_issued_q <= 1'b1;
      else if (read_data_fire) read_issued_q <= 1'b0;
      if (read_done) read_answered_q <= 1'b1;
      else if (read_data_fire) read_answered_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_address_fire) request_read_address_q <= s_axil_araddr;
    if (read_done) expect_rdata_q <= read_data;
  end

  always_comb begin
    if (checking && read_done) assume ((read_valid || read_issued_q) && !read_answered_q);
  end

  // ONE WRITE IN FLIGHT
  always_comb begin
    if (checking) begin
      write_one_address_a : assert (addresses_open_q <= 2'd1);
      write_one_data_a : assert (data_open_q <= 2'd1);
      write_issue_once_a : assert (!write_valid || (write_whole && !write_issued_q));
      write_issue_now_a : assert (!(write_whole && !write_issued_q) || write_valid);
      write_address_a : assert (!write_valid || write_address == request_address_q);
      write_data_a : assert (!write_valid || write_data == request_data_q);
      write_held_a :
      assert (!write_issued_q || (write_address == request_address_q
                                  && write_data == request_data_q));
    end
  end

  // WRITE REQUEST OF THE NEXT CYCLE
  logic                  next_valid_q;
  logic [ADDR_WIDTH-1:0] next_address_q;
  logic [          31:0] next_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_valid_q <= 1'b0;
    else next_valid_q <= write_valid_next;
  end

  always_ff @(posedge clk) begin
    next_address_q <= write_address_next;
    next_data_q <= write_data_next;
  end

  always_comb begin
    if (checking) begin
      next_valid_a : assert (write_valid == next_valid_q);
      next_write_a : assert (write_address == next_address_q && write_data == next_data_q);
    end
  end

  // ONE WRITE RESPONSE PER REQUEST
  always_comb begin
    if (checking) begin
      response_exact_a : assert (s_axil_bvalid == write_answered_q);
      response_issued_a : assert (!write_answered_q || write_issued_q);
      response_code_a : assert (!s_axil_bvalid || s_axil_bresp == expect_bresp_q);
    end
  end

  // ONE READ IN FLIGHT AND ONE READ RESPONSE PER REQUEST
  always_comb begin
    if (checking) begin
      read_one_a : assert (reads_open_q <= 2'd1);
      read_issue_once_a : assert (!read_valid || (reads_open_q == 2'd1 && !read_issued_q));
      read_issue_now_a : assert (!(reads_open_q == 2'd1 && !read_issued_q) || read_valid);
      read_address_a :
      assert (!(read_valid || read_issued_q) || read_address == request_read_address_q);
      read_response_exact_a : assert (s_axil_rvalid == read_answered_q);
      read_response_issued_a : assert (!read_answered_q || read_issued_q);
      read_response_data_a : assert (!s_axil_rvalid || s_axil_rdata == expect_rdata_q);
      read_response_code_a : assert (s_axil_rresp == RESP_OKAY);
    end
  end

  // NOTHING TAKEN IN RESET OR IN ITS FIRST CYCLE
  logic reset_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_left_q <= 1'b0;
    else reset_left_q <= 1'b1;
  end

  always_comb begin
    if (started_q && !reset_left_q) begin
      closed_after_reset_a : assert (!s_axil_awready && !s_axil_wready && !s_axil_arready);
    end
  end

endmodule
