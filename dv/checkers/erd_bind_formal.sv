bind erd_fwd_history erd_fwd_history_formal_chk #(
    .INDEX_WIDTH(INDEX_WIDTH),
    .ROW_WIDTH  (ROW_WIDTH),
    .WAYS_USED  (WAYS_USED),
    .DEPTH      (DEPTH),
    .PORTS      (PORTS)
) u_erd_fwd_history_formal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .push_index  (push_index),
    .push_way    (push_way),
    .push_row    (push_row),
    .lookup_index(lookup_index),
    .lookup_hit  (lookup_hit),
    .lookup_row  (lookup_row)
);

bind erd_verdict_wheel erd_verdict_wheel_formal_chk u_erd_verdict_wheel_formal_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ingress_all_cycle_q    (ingress_all_cycle_q),
    .decide_wheel_valid_l5  (decide_wheel_valid_l5),
    .decide_wheel_arrival_l5(decide_wheel_arrival_l5),
    .decide_wheel_verdict_l5(decide_wheel_verdict_l5),
    .verdict_valid          (verdict_valid),
    .verdict_accept         (verdict_accept),
    .verdict_reason         (verdict_reason),
    .verdict_session        (verdict_session),
    .verdict_client_order_id(verdict_client_order_id),
    .verdict_sequence       (verdict_sequence)
);

bind erd_egress_skid erd_egress_skid_formal_chk u_erd_egress_skid_formal_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .client_push_valid         (client_push_valid),
    .client_push_data          (client_push_data),
    .client_pop                (client_pop),
    .client_free_count         (client_free_count),
    .kill_ingress_cancel_valid (kill_ingress_cancel_valid),
    .kill_ingress_cancel_record(kill_ingress_cancel_record),
    .ingress_kill_cancel_ready (ingress_kill_cancel_ready),
    .m_egress_tvalid           (m_egress_tvalid),
    .m_egress_tready           (m_egress_tready),
    .m_egress_tdata            (m_egress_tdata),
    .m_egress_tlast            (m_egress_tlast),
    .m_egress_tuser            (m_egress_tuser)
);
