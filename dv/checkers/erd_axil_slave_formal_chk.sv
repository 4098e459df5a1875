module erd_axil_slave_formal_chk #(
    parameter int unsigned ADDR_WIDTH = 12
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axil_awvalid,
    input logic                  s_axil_awready,
    input logic [ADDR_WIDTH-1:0] s_axil_awaddr,
    input logic                  s_axil_wvalid,
    input logic                  s_axil_wready,
    input logic [          31:0] s_axil_wdata,
    input logic                  s_axil_bvalid,
    input logic                  s_axil_bready,
    input logic [           1:0] s_axil_bresp,
    input logic                  s_axil_arvalid,
    input logic                  s_axil_arready,
    input logic [ADDR_WIDTH-1:0] s_axil_araddr,
    input logic                  s_axil_rvalid,
    input logic                  s_axil_rready,
    input logic [          31:0] s_axil_rdata,
    input logic [           1:0] s_axil_rresp,
    input logic                  write_valid,
    input logic [ADDR_WIDTH-1:0] write_address,
    input logic [          31:0] write_data,
    input logic                  write_done,
    input logic                  write_error,
    input logic                  write_valid_next,
    input logic [ADDR_WIDTH-1:0] write_address_next,
    input logic [          31:0] write_data_next,
    input logic                  read_valid,
    input logic [ADDR_WIDTH-1:0] read_address,
    input logic                  read_done,
    input logic [          31:0] read_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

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

  // WRITE REQUESTS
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

  // verilator lint_off SYNCASYNCNET  // disable iff samples the asynchronous reset on the clock

  // MASTER AND REGISTER SIDE, assumed by the proof
  address_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  data_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  read_address_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));
  write_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_done |-> (write_valid || write_issued_q) && !write_answered_q);
  read_done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done |-> (read_valid || read_issued_q) && !read_answered_q);

  // ONE WRITE IN FLIGHT
  write_one_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) addresses_open_q <= 2'd1 && data_open_q <= 2'd1);
  write_issue_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_whole && !write_issued_q);
  write_issue_now_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_whole && !write_issued_q |-> write_valid);
  write_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid || write_issued_q |->
      write_address == request_address_q && write_data == request_data_q);

  // WRITE REQUEST OF THE NEXT CYCLE
  next_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid == $past(write_valid_next));
  next_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_address == $past(write_address_next) && write_data == $past(write_data_next));

  // ONE WRITE RESPONSE PER REQUEST
  response_after_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_done |=> s_axil_bvalid);
  response_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid == write_answered_q);
  response_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) write_answered_q |-> write_issued_q);
  response_code_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> s_axil_bresp == expect_bresp_q);

  // ONE READ IN FLIGHT AND ONE READ RESPONSE PER REQUEST
  read_one_open_a :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open_q <= 2'd1);
  read_issue_once_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> reads_open_q == 2'd1 && !read_issued_q);
  read_issue_now_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_open_q == 2'd1 && !read_issued_q |-> read_valid);
  read_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid || read_issued_q |-> read_address == request_read_address_q);
  read_response_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid == read_answered_q);
  read_response_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_answered_q |-> read_issued_q);
  read_response_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid |-> s_axil_rdata == expect_rdata_q && s_axil_rresp == RESP_OKAY);

  // FIRST CYCLE AFTER RESET
  closed_after_reset_a :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // verilator lint_on SYNCASYNCNET

endmodule
