// AXI4-Lite slave front end with one write and one read in flight.
module erd_axil_slave #(
    parameter int unsigned ADDR_WIDTH = 12
) (
    input logic clk,
    input logic rst_n,

    // AXI4-LITE
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [ADDR_WIDTH-1:0] s_axil_awaddr,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [          31:0] s_axil_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           3:0] s_axil_wstrb,    // ignored, every write is a whole word
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [ADDR_WIDTH-1:0] s_axil_araddr,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    // WRITE REQUEST
    output logic                  write_valid,    // one cycle, once address and data are both held
    output logic [ADDR_WIDTH-1:0] write_address,
    output logic [          31:0] write_data,     // address and data held until the response
    input  logic                  write_done,     // in the write_valid cycle or later
    input  logic                  write_error,

    // WRITE REQUEST OF THE NEXT CYCLE
    output logic                  write_valid_next,
    output logic [ADDR_WIDTH-1:0] write_address_next,
    output logic [          31:0] write_data_next,

    // READ REQUEST
    output logic                  read_valid,    // one cycle, the cycle after the address handshake
    output logic [ADDR_WIDTH-1:0] read_address,  // held until the read data is accepted
    input  logic                  read_done,     // in the read_valid cycle or later
    input  logic [          31:0] read_data
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Ready only from the first cycle after reset, so that nothing is accepted in reset.
  logic accepting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accepting_q <= 1'b0;
    else accepting_q <= 1'b1;
  end

  // WRITE CHANNELS
  logic                  address_held_q;
  logic                  data_held_q;
  logic                  write_started_q;
  logic [ADDR_WIDTH-1:0] write_address_q;
  logic [          31:0] write_data_q;
  logic                  bvalid_q;
  logic [           1:0] bresp_q;
  logic                  address_fire;
  logic                  data_fire;
  logic                  response_fire;

  assign s_axil_awready = accepting_q && !address_held_q;
  assign s_axil_wready = accepting_q && !data_held_q;
  assign address_fire = s_axil_awvalid && s_axil_awready;
  assign data_fire = s_axil_wvalid && s_axil_wready;
  assign response_fire = bvalid_q && s_axil_bready;

  assign write_valid = address_held_q && data_held_q && !write_started_q;
  assign write_address = write_address_q;
  assign write_data = write_data_q;

  // NEXT WRITE
  logic address_held_d;
  logic data_held_d;
  logic write_started_d;

  assign address_held_d = address_fire || (address_held_q && !response_fire);
  assign data_held_d = data_fire || (data_held_q && !response_fire);
  assign write_started_d = write_valid || (write_started_q && !response_fire);

  assign write_valid_next = address_held_d && data_held_d && !write_started_d;
  assign write_address_next = address_fire ? s_axil_awaddr : write_address_q;
  assign write_data_next = data_fire ? s_axil_wdata : write_data_q;

  // Both channels stay closed until the response is taken, which keeps one write in flight.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_held_q <= 1'b0;
      data_held_q <= 1'b0;
      write_started_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
    end else begin
      address_held_q <= address_held_d;
      data_held_q <= data_held_d;
      write_started_q <= write_started_d;

      if (write_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_error ? RESP_SLVERR : RESP_OKAY;
      end else if (response_fire) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (address_fire) write_address_q <= s_axil_awaddr;
    if (data_fire) write_data_q <= s_axil_wdata;
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;

  // READ CHANNELS
  logic                  read_held_q;
  logic                  read_started_q;
  logic [ADDR_WIDTH-1:0] read_address_q;
  logic                  rvalid_q;
  logic [          31:0] rdata_q;
  logic                  read_address_fire;
  logic                  read_data_fire;

  assign s_axil_arready = accepting_q && !read_held_q;
  assign read_address_fire = s_axil_arvalid && s_axil_arready;
  assign read_data_fire = rvalid_q && s_axil_rready;

  assign read_valid = read_held_q && !read_started_q;
  assign read_address = read_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held_q <= 1'b0;
      read_started_q <= 1'b0;
      rvalid_q <= 1'b0;
    end else begin
      if (read_address_fire) read_held_q <= 1'b1;
      else if (read_data_fire) read_held_q <= 1'b0;

      if (read_valid) read_started_q <= 1'b1;
      else if (read_data_fire) read_started_q <= 1'b0;

      if (read_done) rvalid_q <= 1'b1;
      else if (read_data_fire) rvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_address_fire) read_address_q <= s_axil_araddr;
    if (read_done) rdata_q <= read_data;
  end

  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = RESP_OKAY;

endmodule
