bind erd_order_table erd_order_table_chk #(
    .DEPTH(HISTORY_DEPTH)
) u_erd_order_table_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .phase              (ingress_all_phase_q),
    .history_push       (history_push),
    .push_set           (image_a1.set),
    .push_way           (image_a1.way),
    .push_slot          (history_push_slot),
    .history_valid      (u_history.entry_valid_q),
    .order_write_valid  (order_write_valid),
    .report_write_valid (report_write_valid),
    .write_superseded   (write_superseded),
    .query_slot         (history_query_slot),
    .write_set          (bank_address),
    .write_way          (order_write_valid ? order_write.way : write_q.way),
    .bank_enable        (bank_enable),
    .bank_write         (bank_write),
    .init_write         (init_write),
    .apply_valid_a0     (eval_all_apply_valid_a0),
    .apply_report_a0    (eval_all_apply_report_a0),
    .apply_valid_a1     (eval_all_apply_valid_a1),
    .predicted_report_a0(candidate_q.report_lane)
);
