[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang -D ERD_SIZE_FORMAL erd_pkg.sv erd_phase_ring.sv erd_sram_sp.sv erd_fwd_history.sv erd_table_banks.sv erd_booth_recode.sv erd_booth_pp.sv erd_dadda_tree.sv erd_prefix_add.sv erd_report_proc.sv erd_order_reduce.sv erd_order_resolve.sv erd_order_apply.sv erd_order_images.sv erd_order_table.sv erd_formal_reset.sv erd_formal_lanes.sv erd_order_table_prop.sv --top erd_order_table_prop
prep -top erd_order_table_prop

[files]
rtl/erd_pkg.sv
rtl/erd_phase_ring.sv
rtl/erd_sram_sp.sv
rtl/erd_fwd_history.sv
rtl/erd_table_banks.sv
rtl/erd_booth_recode.sv
rtl/erd_booth_pp.sv
rtl/erd_dadda_tree.sv
rtl/erd_prefix_add.sv
rtl/erd_report_proc.sv
rtl/erd_order_reduce.sv
rtl/erd_order_resolve.sv
rtl/erd_order_apply.sv
rtl/erd_order_images.sv
rtl/erd_order_table.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_formal_lanes.sv
dv/formal/erd_order_table_prop.sv
