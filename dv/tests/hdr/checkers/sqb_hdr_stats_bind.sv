// Statistics checker binding

bind sqb_hdr_stats sqb_hdr_stats_chk u_stats_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (cfg.start),
    .width       (cfg.frame.width),
    .height      (cfg.frame.height),
    .out_valid   (out.valid),
    .out_pos     (out.pos),
    .update_valid(update_valid),
    .update_bin  (update_bin),
    .update_value(update_value),
    .out_pixel   (out.pixel),
    .histogram   (histogram),
    .pixel_count (pixel_count),
    .record_valid(stats.valid),
    .record_ready(stats.ready),
    .record_data (stats.data),
    .record_last (stats.last)
);
