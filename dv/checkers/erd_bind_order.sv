bind erd_order_table erd_order_table_chk u_erd_order_table_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .init_active   (regs_all_init_active_q),
    .bank_enable   (u_banks.bank_enable),
    .bank_write    (u_banks.bank_write),
    .push_valid    (u_banks.push_valid),
    .push_set      (u_banks.push_set),
    .push_way      (u_banks.push_way),
    .key_event_w3  ({lane_w3[1].kind == EVENT_REPORT, lane_w3[0].kind == EVENT_ORDER}),
    .key_event_w4  ({lane_w4[1].kind == EVENT_REPORT, lane_w4[0].kind == EVENT_ORDER}),
    .reduce_bits   (reduce_bits),
    .resolve_bits  (resolve_bits),
    .visit_valid_l5(otable_kill_visit_valid_l5),
    .visit_mark_l5 (otable_kill_visit_mark_l5)
);
