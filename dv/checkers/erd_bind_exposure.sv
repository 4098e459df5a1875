bind erd_exposure erd_exposure_chk #(
    .WAYS_USED  (WAYS),
    .INDEX_WIDTH(POSITION_SET_WIDTH),
    .ROW_WIDTH  (POSITION_ENTRY_WIDTH)
) u_erd_position_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .init_active   (regs_all_init_active_q),
    .push_valid    (u_position_table.u_banks.push_valid),
    .push_index    (u_position_table.u_banks.push_set),
    .push_way      (u_position_table.u_banks.push_way),
    .push_row      (u_position_table.u_banks.push_row),
    .ram_enable    (u_position_table.u_banks.bank_enable),
    .ram_write     (u_position_table.u_banks.bank_write),
    .ram_address   (u_position_table.u_banks.bank_address),
    .ram_write_data(u_position_table.u_banks.bank_write_row),
    .keyed         ({ingress_all_report_w4.kind == EVENT_REPORT
        && !ingress_all_report_w4.framing_error && !ingress_all_report_w4.bad_field,
                     ingress_all_order_w4.kind == EVENT_ORDER}),
    .resolve_match ({u_position_table.g_resolve[1].match, u_position_table.g_resolve[0].match}),
    .held_valid    (1'b0),
    .held_index    ('0),
    .held_row      ('0),
    .held_mask     ('0)
);

bind erd_exposure erd_exposure_chk #(
    .WAYS_USED  (1),
    .INDEX_WIDTH(ACCOUNT_INDEX_WIDTH),
    .ROW_WIDTH  (ACCOUNT_STATE_WIDTH)
) u_erd_account_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase         (phase),
    .init_active   (regs_all_init_active_q),
    .push_valid    (u_account_state.push_valid),
    .push_index    (u_account_state.push_index),
    .push_way      (u_account_state.push_way),
    .push_row      (u_account_state.push_row),
    .ram_enable    (u_account_state.ram_enable),
    .ram_write     (u_account_state.ram_write),
    .ram_address   (u_account_state.ram_address),
    .ram_write_data(u_account_state.ram_write_row),
    .keyed         ('0),
    .resolve_match ('0),
    // An order rejected with GATE_DISABLED leaves both bucket fields of its account as the row
    // before it, or as a state WRITE of its round wrote them.
    .held_valid    (ingress_all_order_w4.kind == EVENT_ORDER && !ingress_all_order_w4.framing_error
        && !ingress_all_order_w4.bad_field && ingress_all_order_w4.disabled
        && ingress_all_order_w4.account < ACCOUNT_FIELD_WIDTH'(ACCOUNTS)),
    .held_index    (account_index_w4[0]),
    .held_row      (round_q.same_account && round_q.report_account_write ? write_account
        : account_l1[0]),
    .held_mask     (account_state_t'{bucket_time: '1, bucket_level: '1, default: '0})
);
