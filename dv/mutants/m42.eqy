# Run from the repository root: eqy -f -d <work folder> dv/mutants/m42.eqy
# The RAM macros are read as black boxes from the flow's platform files, as make elab does.
[gold]
read_verilog -sv -lib /opt/orfs/flow/platforms/asap7/verilog/fakeram7_256x256.sv
read_liberty -lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib
read_slang -D ERD_SIZE_SMALL rtl/erd_pkg.sv rtl/erd_sram_sp.sv rtl/erd_phase_ring.sv rtl/erd_staging_bank.sv rtl/erd_ref_tables.sv --top erd_ref_tables
prep -top erd_ref_tables

[gate]
exec -- sh -c "sed '427s/instrument_enable = 1'\\''b0;/instrument_enable = 1'\\''b1;/' rtl/erd_ref_tables.sv > /tmp/erd_ref_tables_m42.sv"
exec -- sh -c "sed -n 427p /tmp/erd_ref_tables_m42.sv | grep -q -F \"instrument_enable = 1'b1;\""
read_verilog -sv -lib /opt/orfs/flow/platforms/asap7/verilog/fakeram7_256x256.sv
read_liberty -lib /opt/orfs/flow/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib
read_slang -D ERD_SIZE_SMALL rtl/erd_pkg.sv rtl/erd_sram_sp.sv rtl/erd_phase_ring.sv rtl/erd_staging_bank.sv /tmp/erd_ref_tables_m42.sv --top erd_ref_tables
prep -top erd_ref_tables

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
