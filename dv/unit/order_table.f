// Without the passes that can fold a one-line fault out of the model's class header, which makes
// a mutant row recompile the whole testbench
-fno-life
-fno-life-post
-fno-dfg
-fno-localize
rtl/erd_pkg.sv
rtl/erd_phase_ring.sv
rtl/erd_sram_sp.sv
rtl/erd_booth_recode.sv
rtl/erd_booth_pp.sv
rtl/erd_dadda_tree.sv
rtl/erd_prefix_add.sv
rtl/erd_fwd_history.sv
rtl/erd_table_banks.sv
rtl/erd_report_proc.sv
rtl/erd_order_reduce.sv
rtl/erd_order_resolve.sv
rtl/erd_order_apply.sv
rtl/erd_order_images.sv
rtl/erd_order_table.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_2048x39.sv
dv/checkers/erd_sram_sp_chk.sv
dv/checkers/erd_fwd_history_formal_chk.sv
dv/checkers/erd_order_table_chk.sv
dv/checkers/erd_bind_order.sv
dv/unit/erd_order_table_tb.sv
