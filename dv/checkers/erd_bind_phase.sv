bind erd_phase_ring erd_phase_ring_chk u_erd_phase_ring_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase_q        (phase_q),
    .phase_one_hot_q(phase_one_hot_q)
);

bind erd_gate erd_phase_chk #(
    .COPIES(11)
) u_erd_phase_chk (
    .clk(clk),
    .rst_n(gate_rst_n),
    .ingress_phase(u_ingress.window_phase),
    .unit_phase({
      u_audit.u_phase_ring.phase_q,
      u_check_eval.u_phase_ring.phase_q,
      u_exposure.u_phase_ring.phase_q,
      u_rate_kill.u_kill_walker.u_phase_ring.phase_q,
      u_notional_mul.u_phase_ring.phase_q,
      u_order_table.u_phase_ring.phase_q,
      u_ref_price.u_phase_ring.phase_q,
      u_ref_tables.u_phase_ring.phase_q,
      u_regs.u_phase_ring.phase_q,
      u_check_eval.u_static_checks.u_phase_ring.phase_q,
      u_rate_kill.u_token_buckets.u_phase_ring.phase_q
    })
);
