bind erd_fifo erd_fifo_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_erd_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .fill_count(fill_count),
    .free_count(free_count)
);

bind erd_sram_sp erd_sram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_erd_sram_sp_chk (
    .clk           (clk),
    .ram_enable    (ram_enable),
    .ram_write     (ram_write),
    .ram_address   (ram_address),
    .ram_write_data(ram_write_data),
    .ram_read_data (ram_read_data)
);
