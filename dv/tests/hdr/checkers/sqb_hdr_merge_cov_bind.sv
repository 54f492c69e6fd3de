// Merge cover bindings

bind sqb_hdr_merge sqb_hdr_merge_cov u_merge_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .live           (live),
    .below_black    (slot.sample[STREAM_E0] < black),
    .count_valid    (count.valid),
    .count_saturated(count.saturated),
    .count_dark     (count.dark)
);

bind sqb_hdr_merge_stage sqb_hdr_merge_stage_cov u_merge_stage_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .decide   (enable && valid_pipe[4]),
    .saturated(saturated_pipe[SATURATED_DELAY-1]),
    .ghost    (ghost_hit)
);
