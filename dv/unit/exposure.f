rtl/erd_pkg.sv
rtl/erd_phase_ring.sv
rtl/erd_sram_sp.sv
rtl/erd_prefix_add.sv
rtl/erd_dadda_tree.sv
rtl/erd_row_sum.sv
rtl/erd_fwd_history.sv
rtl/erd_table_banks.sv
rtl/erd_position_check.sv
rtl/erd_credit_check.sv
rtl/erd_bucket_update.sv
rtl/erd_exposure_update.sv
rtl/erd_exposure_figures.sv
rtl/erd_position_table.sv
rtl/erd_account_state.sv
rtl/erd_exposure.sv
dv/models/fakeram7_256x256.sv
dv/models/fakeram7_2048x39.sv
dv/checkers/erd_sram_sp_chk.sv
dv/checkers/erd_exposure_chk.sv
dv/checkers/erd_bind_exposure.sv
dv/checkers/erd_position_range_chk.sv
dv/checkers/erd_bind_position.sv
dv/unit/erd_exposure_model_pkg.sv
dv/unit/erd_exposure_model_stim_pkg.sv
dv/unit/erd_exposure_tb.sv
