bind erd_exposure erd_position_range_chk u_erd_position_range_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .phase                 (phase),
    .order_sum             (u_position_check.value_sums[2:0]),
    .report_sum            (u_position_check.value_sums[8:3]),
    .order_net             (order_net),
    .report_net            (report_net),
    .report_open_buy       (report_open_buy),
    .report_open_sell      (report_open_sell),
    .checked_position      (checked_position),
    .order_sell            (order_sell),
    .long_over             (long_over),
    .short_over            (short_over),
    .order_moves           (order_moves),
    .report_into_order     (round_q.report_first && round_q.same_position),
    .order_moves_copy      (order_moves_copy_q),
    .report_into_order_copy(report_into_order_copy_q)
);
