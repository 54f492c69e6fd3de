// RAM FIFO checker binding, for every instance

bind sqb_ram_fifo sqb_ram_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .BYPASS(BYPASS)
) u_ram_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .in_data     (in_data),
    .out_valid   (out_valid),
    .out_ready   (out_ready),
    .out_data    (out_data),
    .count       (count),
    .ram_write   (ram_write),
    .ram_read    (ram_read),
    .write_ptr   (write_ptr),
    .read_ptr    (read_ptr),
    .ram_count   (ram_count),
    .read_pending(read_pending),
    .head_count  (head_count),
    .bypass      (bypass),
    .fill        (fill)
);
