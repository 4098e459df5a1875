# Every register starts at zero on both sides, reset is held low in the first cycle and rst_n is
# free after that. The phase comes from a ring reset with the unit, as erd_exposure connects it.
# The account RAM is cut at its request: the enable, the write strobe and the address and data masked
# by them are compared, and the read data is one input shared by both sides. This rests on
# erd_sram_sp, which takes the address and data only under those strobes.

[gold]
read_slang -D ERD_SIZE_SMALL gold/rtl/erd_pkg.sv gold/rtl/erd_phase_ring.sv gold/rtl/erd_fwd_history.sv gold/rtl/erd_account_state.sv --top erd_account_state_seen <<EOT
(* blackbox *)
module erd_sram_cut
  import erd_pkg::*;
(
    input  logic                           request_enable,
    input  logic                           request_write,
    input  logic [ACCOUNT_INDEX_WIDTH-1:0] request_address,
    input  logic [ACCOUNT_STATE_WIDTH-1:0] request_data,
    output logic [ACCOUNT_STATE_WIDTH-1:0] read_data
);
endmodule

module erd_sram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int GROUP_MACROS = 4,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ram_enable,
    input  logic                  ram_write,
    input  logic [ADDR_WIDTH-1:0] ram_address,
    input  logic [     WIDTH-1:0] ram_write_data,
    output logic [     WIDTH-1:0] ram_read_data
);
  logic request_write;
  logic [ADDR_WIDTH-1:0] request_address;
  logic [WIDTH-1:0] request_data;

  assign request_write = ram_enable && ram_write;
  assign request_address = ram_enable ? ram_address : '0;
  assign request_data = request_write ? ram_write_data : '0;

  erd_sram_cut u_cut (
      .request_enable (ram_enable),
      .request_write  (request_write),
      .request_address(request_address),
      .request_data   (request_data),
      .read_data      (ram_read_data)
  );
endmodule

module erd_account_state_seen
  import erd_pkg::*; #(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input logic [INIT_ROW_WIDTH-1:0] init_row,
    input logic [LANES-1:0] read_valid_w2,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] read_index_w2,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] lookup_index_w3,
    output logic [TOD_WIDTH-1:0] order_bucket_time_w3,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] round_index,
    input logic report_first,
    output account_state_t [LANES-1:0] row_l1,
    input account_state_t [LANES-1:0][OUTCOMES-1:0] image,
    input logic [LANES-1:0][OUTCOMES-1:0] image_writes,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] next_index_w3,
    input logic decision_l4,
    output account_state_t [LANES-1:0][OUTCOMES-1:0] image_l4
);
  logic started_q;
  logic reset_n;
  logic [PHASE_WIDTH-1:0] phase_count;
  logic [PHASES-1:0] phase;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (reset_n),
      .phase_q        (phase_count),
      .phase_one_hot_q(phase)
  );

  erd_account_state u_account_state (
      .clk                 (clk),
      .rst_n               (reset_n),
      .phase               (phase),
      .init_active         (init_active),
      .init_row            (init_row),
      .read_valid_w2       (read_valid_w2),
      .read_index_w2       (read_index_w2),
      .lookup_index_w3     (lookup_index_w3),
      .order_bucket_time_w3(order_bucket_time_w3),
      .round_index         (round_index),
      .report_first        (report_first),
      .row_l1              (row_l1),
      .image               (image),
      .image_writes        (image_writes),
      .next_index_w3       (next_index_w3),
      .decision_l4         (decision_l4),
      .image_l4            (image_l4)
  );
endmodule
EOT
prep -top erd_account_state_seen
flatten
setundef -init -zero
expose -evert t:erd_sram_cut
delete =erd_sram_cut
cd erd_account_state_seen
rename u_account_state.u_array.u_cut.read_data array_read_data
cd ..

[gate]
read_slang -D ERD_SIZE_SMALL gate/rtl/erd_pkg.sv gate/rtl/erd_phase_ring.sv gate/rtl/erd_fwd_history.sv gate/rtl/erd_account_state.sv --top erd_account_state_seen <<EOT
(* blackbox *)
module erd_sram_cut
  import erd_pkg::*;
(
    input  logic                           request_enable,
    input  logic                           request_write,
    input  logic [ACCOUNT_INDEX_WIDTH-1:0] request_address,
    input  logic [ACCOUNT_STATE_WIDTH-1:0] request_data,
    output logic [ACCOUNT_STATE_WIDTH-1:0] read_data
);
endmodule

module erd_sram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int GROUP_MACROS = 4,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  ram_enable,
    input  logic                  ram_write,
    input  logic [ADDR_WIDTH-1:0] ram_address,
    input  logic [     WIDTH-1:0] ram_write_data,
    output logic [     WIDTH-1:0] ram_read_data
);
  logic request_write;
  logic [ADDR_WIDTH-1:0] request_address;
  logic [WIDTH-1:0] request_data;

  assign request_write = ram_enable && ram_write;
  assign request_address = ram_enable ? ram_address : '0;
  assign request_data = request_write ? ram_write_data : '0;

  erd_sram_cut u_cut (
      .request_enable (ram_enable),
      .request_write  (request_write),
      .request_address(request_address),
      .request_data   (request_data),
      .read_data      (ram_read_data)
  );
endmodule

module erd_account_state_seen
  import erd_pkg::*; #(
    localparam int LANES = 2,
    localparam int OUTCOMES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input logic [INIT_ROW_WIDTH-1:0] init_row,
    input logic [LANES-1:0] read_valid_w2,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] read_index_w2,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] lookup_index_w3,
    output logic [TOD_WIDTH-1:0] order_bucket_time_w3,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] round_index,
    input logic report_first,
    output account_state_t [LANES-1:0] row_l1,
    input account_state_t [LANES-1:0][OUTCOMES-1:0] image,
    input logic [LANES-1:0][OUTCOMES-1:0] image_writes,
    input logic [LANES-1:0][ACCOUNT_INDEX_WIDTH-1:0] next_index_w3,
    input logic decision_l4,
    output account_state_t [LANES-1:0][OUTCOMES-1:0] image_l4
);
  logic started_q;
  logic reset_n;
  logic [PHASE_WIDTH-1:0] phase_count;
  logic [PHASES-1:0] phase;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign reset_n = rst_n && started_q;

  erd_phase_ring u_phase_ring (
      .clk            (clk),
      .rst_n          (reset_n),
      .phase_q        (phase_count),
      .phase_one_hot_q(phase)
  );

  erd_account_state u_account_state (
      .clk                 (clk),
      .rst_n               (reset_n),
      .phase               (phase),
      .init_active         (init_active),
      .init_row            (init_row),
      .read_valid_w2       (read_valid_w2),
      .read_index_w2       (read_index_w2),
      .lookup_index_w3     (lookup_index_w3),
      .order_bucket_time_w3(order_bucket_time_w3),
      .round_index         (round_index),
      .report_first        (report_first),
      .row_l1              (row_l1),
      .image               (image),
      .image_writes        (image_writes),
      .next_index_w3       (next_index_w3),
      .decision_l4         (decision_l4),
      .image_l4            (image_l4)
  );
endmodule
EOT
prep -top erd_account_state_seen
flatten
setundef -init -zero
expose -evert t:erd_sram_cut
delete =erd_sram_cut
cd erd_account_state_seen
rename u_account_state.u_array.u_cut.read_data array_read_data
cd ..

[options]
insbuf off

# Only ports are matched, so the write flags are proved in one partition with the phase ring.
[match erd_account_state_seen]
nodefault
gold-match clk
gold-match rst_n
gold-match init_*
gold-match read_*
gold-match lookup_index_w3
gold-match order_bucket_time_w3
gold-match round_index
gold-match report_first
gold-match row_l1
gold-match image
gold-match image_*
gold-match next_index_w3
gold-match decision_l4
gold-match u_account_state.u_array.u_cut.request_*
gold-match array_read_data

[partition erd_account_state_seen]
merge *

# Four-frame signal correspondence merges the equal registers before PDR.
[strategy pdr]
use sby
xprop off
engine abc &get; &scorr -F 4; &put; dc2; orpos; pdr
