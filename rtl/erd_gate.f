rtl/erd_pkg.sv
rtl/erd_reset_sync.sv
rtl/erd_sync.sv
rtl/erd_phase_ring.sv
rtl/erd_fifo.sv
rtl/erd_sram_sp.sv
rtl/erd_booth_recode.sv
rtl/erd_booth_pp.sv
rtl/erd_dadda_tree.sv
rtl/erd_prefix_add.sv
rtl/erd_booth_mul.sv
rtl/erd_row_sum.sv
rtl/erd_product_chain.sv
rtl/erd_fwd_history.sv
rtl/erd_table_banks.sv
rtl/erd_egress_skid.sv
rtl/erd_ingress.sv
rtl/erd_axil_slave.sv
rtl/erd_regs.sv
rtl/erd_staging_bank.sv
rtl/erd_ref_tables.sv
rtl/erd_ref_price.sv
rtl/erd_notional_mul.sv
rtl/erd_static_checks.sv
rtl/erd_verdict_wheel.sv
rtl/erd_check_eval.sv
rtl/erd_report_proc.sv
rtl/erd_order_reduce.sv
rtl/erd_order_resolve.sv
rtl/erd_order_apply.sv
rtl/erd_order_images.sv
rtl/erd_order_table.sv
rtl/erd_position_check.sv
rtl/erd_credit_check.sv
rtl/erd_position_table.sv
rtl/erd_account_state.sv
rtl/erd_bucket_update.sv
rtl/erd_exposure_update.sv
rtl/erd_exposure_figures.sv
rtl/erd_exposure.sv
rtl/erd_refill_mul.sv
rtl/erd_token_buckets.sv
rtl/erd_kill_walker.sv
rtl/erd_rate_kill.sv
rtl/erd_audit_counters.sv
rtl/erd_audit.sv
rtl/erd_gate.sv
