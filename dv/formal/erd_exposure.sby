[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang -D ERD_SIZE_FORMAL erd_pkg.sv erd_phase_ring.sv erd_sram_sp.sv erd_fwd_history.sv erd_table_banks.sv erd_booth_recode.sv erd_booth_pp.sv erd_dadda_tree.sv erd_prefix_add.sv erd_row_sum.sv erd_position_check.sv erd_credit_check.sv erd_position_table.sv erd_account_state.sv erd_bucket_update.sv erd_exposure_update.sv erd_exposure_figures.sv erd_exposure.sv erd_formal_reset.sv erd_formal_lanes.sv erd_exposure_prop.sv --top erd_exposure_prop
prep -top erd_exposure_prop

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
rtl/erd_row_sum.sv
rtl/erd_position_check.sv
rtl/erd_credit_check.sv
rtl/erd_position_table.sv
rtl/erd_account_state.sv
rtl/erd_bucket_update.sv
rtl/erd_exposure_update.sv
rtl/erd_exposure_figures.sv
rtl/erd_exposure.sv
dv/formal/erd_formal_reset.sv
dv/formal/erd_formal_lanes.sv
dv/formal/erd_exposure_prop.sv
