module erd_sram_sp_chk #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input logic                  clk,
    input logic                  ram_enable,
    input logic                  ram_write,
    input logic [ADDR_WIDTH-1:0] ram_address,
    input logic [     WIDTH-1:0] ram_write_data,
    input logic [     WIDTH-1:0] ram_read_data
);

  logic ram_read;

  assign ram_read = ram_enable && !ram_write;

  // REQUEST
  enable_known_a :
  assert property (@(posedge clk) !$isunknown(ram_enable));
  request_known_a :
  assert property (@(posedge clk) ram_enable |-> !$isunknown({ram_write, ram_address}));
  address_range_a :
  assert property (@(posedge clk) ram_enable |-> int'(ram_address) < DEPTH);

  // READ DATA HOLD
  // Read data changes only two cycles after a read.
  read_hold_a :
  assert property (@(posedge clk) !ram_read |-> ##2 $stable(ram_read_data));

  // SCOREBOARD
  logic [WIDTH-1:0] written_rows[int];
  // read of a written row, one and two cycles ago
  logic [1:0] expected_valid_q;
  logic [1:0][WIDTH-1:0] expected_data_q;

  initial begin
    expected_valid_q = '0;
    forever begin
      @(posedge clk);
      expected_valid_q[1] <= expected_valid_q[0];
      expected_data_q[1]  <= expected_data_q[0];
      expected_valid_q[0] <= 1'b0;
      if (ram_enable && ram_write) written_rows[int'(ram_address)] = ram_write_data;
      if (ram_read && written_rows.exists(int'(ram_address))) begin
        expected_valid_q[0] <= 1'b1;
        expected_data_q[0]  <= written_rows[int'(ram_address)];
      end
    end
  end

  read_data_a :
  assert property (@(posedge clk) expected_valid_q[1] |-> ram_read_data == expected_data_q[1]);

endmodule
