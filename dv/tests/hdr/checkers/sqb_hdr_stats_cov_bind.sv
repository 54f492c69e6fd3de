// Statistics cover binding

bind sqb_hdr_stats sqb_hdr_stats_cov u_stats_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .forward     (forward && bin_valid),
    .update_valid(update_valid),
    .update_bin  (update_bin)
);
