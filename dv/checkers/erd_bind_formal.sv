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

bind erd_axil_slave erd_axil_slave_formal_chk #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_erd_axil_slave_formal_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axil_awvalid    (s_axil_awvalid),
    .s_axil_awready    (s_axil_awready),
    .s_axil_awaddr     (s_axil_awaddr),
    .s_axil_wvalid     (s_axil_wvalid),
    .s_axil_wready     (s_axil_wready),
    .s_axil_wdata      (s_axil_wdata),
    .s_axil_bvalid     (s_axil_bvalid),
    .s_axil_bready     (s_axil_bready),
    .s_axil_bresp      (s_axil_bresp),
    .s_axil_arvalid    (s_axil_arvalid),
    .s_axil_arready    (s_axil_arready),
    .s_axil_araddr     (s_axil_araddr),
    .s_axil_rvalid     (s_axil_rvalid),
    .s_axil_rready     (s_axil_rready),
    .s_axil_rdata      (s_axil_rdata),
    .s_axil_rresp      (s_axil_rresp),
    .write_valid       (write_valid),
    .write_address     (write_address),
    .write_data        (write_data),
    .write_done        (write_done),
    .write_error       (write_error),
    .write_valid_next  (write_valid_next),
    .write_address_next(write_address_next),
    .write_data_next   (write_data_next),
    .read_valid        (read_valid),
    .read_address      (read_address),
    .read_done         (read_done),
    .read_data         (read_data)
);

bind erd_regs erd_regs_formal_chk u_erd_regs_formal_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .phase_q                  (phase_q),
    .regs_ingress_open_q      (regs_ingress_open_q),
    .regs_ingress_access_valid(regs_ingress_access_valid),
    .access_taken             (access_taken),
    .s_axil_bvalid            (s_axil_bvalid),
    .s_axil_bresp             (s_axil_bresp),
    .access_start             (access_start)
);

bind erd_order_table erd_table_keys_formal_chk #(
    .DEPTH    (OPEN_SETS),
    .WIDTH    (ORDER_ENTRY_WIDTH),
    .POSITIONS(1'b0)
) u_erd_order_keys_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .init_active    (regs_all_init_active_q),
    .access_write_w4(ingress_all_report_w4.kind == EVENT_ACCESS
        && ingress_all_report_w4.access.write
        && ingress_all_report_w4.access.table_id == TABLE_OPEN_ORDER),
    .bank_enable    (u_banks.bank_enable),
    .bank_write     (u_banks.bank_write),
    .bank_address   (u_banks.bank_address),
    .bank_write_row (u_banks.bank_write_row)
);

bind erd_exposure erd_table_keys_formal_chk #(
    .DEPTH    (erd_pkg::POSITION_SETS),
    .WIDTH    (POSITION_ENTRY_WIDTH),
    .POSITIONS(1'b1)
) u_erd_position_keys_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .init_active    (regs_all_init_active_q),
    .access_write_w4(ingress_all_report_w4.kind == EVENT_ACCESS
        && ingress_all_report_w4.access.write
        && ingress_all_report_w4.access.table_id == TABLE_POSITION),
    .bank_enable    (u_position_table.u_banks.bank_enable),
    .bank_write     (u_position_table.u_banks.bank_write),
    .bank_address   (u_position_table.u_banks.bank_address),
    .bank_write_row (u_position_table.u_banks.bank_write_row)
);

bind erd_gate erd_kill_walker_formal_chk u_erd_kill_walker_formal_chk (
    .clk                           (clk),
    .rst_n                         (gate_rst_n),
    .phase_one_hot_q               (u_rate_kill.u_kill_walker.phase_one_hot_q),
    .kill_walker_rise              (u_rate_kill.kill_walker_rise),
    .kill_walker_any_q             (u_rate_kill.kill_walker_any_q),
    .report_slot_free              (u_ingress.report_slot_free),
    .regs_ingress_access_valid     (regs_ingress_access_valid),
    .otable_write_taken            (u_rate_kill.kill_walker_write_taken),
    .kill_ingress_visit            (kill_ingress_visit_q),
    .kill_otable_visit_generation_q(kill_otable_visit_generation_q),
    .otable_kill_visit_valid_l5    (otable_kill_visit_valid_l5),
    .otable_kill_visit_mark_l5     (otable_kill_visit_mark_l5),
    .otable_kill_visit_left_l5     (otable_kill_visit_left_l5),
    .otable_kill_rewalk_l5         (otable_kill_rewalk_l5),
    .kill_ingress_cancel_valid     (kill_ingress_cancel_valid),
    .ingress_kill_cancel_ready     (ingress_kill_cancel_ready),
    .kill_regs_walking_q           (kill_regs_walking_q)
);
