bind erd_position_table erd_exposure_chk #(
    .WAYS_USED  (WAYS),
    .INDEX_WIDTH(POSITION_SET_WIDTH),
    .ROW_WIDTH  (POSITION_ENTRY_WIDTH)
) u_erd_exposure_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .init_active    (init_active),
    .apply_valid_a1 (apply_valid_a1),
    .apply_report_a1(apply_report_a1),
    .push_valid_a1  (push_valid_a1),
    .push_index     (apply_set_q),
    .push_way       (apply_way_q),
    .push_row       (post_row_a1),
    .ram_enable     (bank_enable),
    .ram_write      (bank_write),
    .ram_address    (bank_address),
    .ram_write_data (bank_write_row)
);

bind erd_account_state erd_exposure_chk #(
    .WAYS_USED  (1),
    .INDEX_WIDTH(ACCOUNT_INDEX_WIDTH),
    .ROW_WIDTH  (ACCOUNT_STATE_WIDTH)
) u_erd_exposure_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase          (phase),
    .init_active    (init_active),
    .apply_valid_a1 (apply_valid_a1),
    .apply_report_a1(apply_report_a1),
    .push_valid_a1  (push_valid_a1),
    .push_index     (apply_index_q),
    .push_way       (ONLY_WAY),
    .push_row       (post_row_a1),
    .ram_enable     (ram_enable),
    .ram_write      (ram_write),
    .ram_address    (ram_address),
    .ram_write_data (ram_write_row)
);
