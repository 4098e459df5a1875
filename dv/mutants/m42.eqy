# RAM MACROS
# The macros are black boxes with the ports of the ASAP7 fakeram views. Both designs drive them
# from the same nets, so their inputs are compared like any other net and their read data enter
# both sides as the same free values.
[script]
read_verilog -sv -lib <<EOT
module fakeram7_256x256 (output logic [255:0] rd_out, input logic [7:0] addr_in, input logic we_in, input logic [255:0] wd_in, input logic clk, input logic ce_in); endmodule
module fakeram7_2048x39 (output logic [38:0] rd_out, input logic [10:0] addr_in, input logic we_in, input logic [38:0] wd_in, input logic clk, input logic ce_in); endmodule
EOT

[gold]
read_slang -D ERD_SIZE_SMALL gold/rtl/erd_pkg.sv gold/rtl/erd_sram_sp.sv gold/rtl/erd_phase_ring.sv gold/rtl/erd_staging_bank.sv gold/rtl/erd_ref_tables.sv --top erd_ref_tables
prep -top erd_ref_tables

[gate]
read_slang -D ERD_SIZE_SMALL gate/rtl/erd_pkg.sv gate/rtl/erd_sram_sp.sv gate/rtl/erd_phase_ring.sv gate/rtl/erd_staging_bank.sv gate/rtl/erd_ref_tables.sv --top erd_ref_tables
prep -top erd_ref_tables

# INITIAL STATE
# Every register is a match point and rst_n stays a free input, so each partition is proved from
# any state, reset at the first cycle included. Flops start unknown, read by eqy as X on the gold
# side and as any value on the gate side.

# ROW SLICES
# The staged multiplier write is split into gates so that each of its 128 rows is proved alone.
# As one partition, or with the whole array as input to each row, it takes many minutes.
[script]
demuxmap
bwmuxmap
splitcells
opt_clean

[collect *]
join /^(?!staged_multiplier_q$).*$/

# Induction does not finish on the staged multiplier read within minutes, while pdr proves it in
# about a second.
[strategy sat]
use sat
depth 5
noapply erd_ref_tables.report_staged_multiplier

[strategy pdr]
use sby
engine abc pdr
