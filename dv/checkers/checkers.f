dv/checkers/erd_audit_chk.sv
dv/checkers/erd_axil_slave_formal_chk.sv
dv/checkers/erd_check_eval_chk.sv
dv/checkers/erd_egress_skid_formal_chk.sv
dv/checkers/erd_exposure_chk.sv
dv/checkers/erd_fifo_chk.sv
dv/checkers/erd_phase_chk.sv
dv/checkers/erd_phase_ring_chk.sv
dv/checkers/erd_fwd_history_formal_chk.sv
dv/checkers/erd_kill_walker_formal_chk.sv
dv/checkers/erd_ingress_chk.sv
dv/checkers/erd_order_table_chk.sv
dv/checkers/erd_position_range_chk.sv
dv/checkers/erd_rate_kill_chk.sv
dv/checkers/erd_ref_price_chk.sv
dv/checkers/erd_ref_tables_chk.sv
dv/checkers/erd_regs_chk.sv
dv/checkers/erd_regs_formal_chk.sv
dv/checkers/erd_sram_sp_chk.sv
dv/checkers/erd_table_keys_formal_chk.sv
dv/checkers/erd_verdict_wheel_formal_chk.sv
dv/checkers/erd_cover.sv
dv/checkers/erd_bind_audit.sv
dv/checkers/erd_bind_check.sv
dv/checkers/erd_bind_config.sv
dv/checkers/erd_bind_cover.sv
dv/checkers/erd_bind_exposure.sv
dv/checkers/erd_bind_formal.sv
dv/checkers/erd_bind_ingress.sv
dv/checkers/erd_bind_kill.sv
dv/checkers/erd_bind_order.sv
dv/checkers/erd_bind_phase.sv
dv/checkers/erd_bind_position.sv
dv/checkers/erd_bind_wrappers.sv
