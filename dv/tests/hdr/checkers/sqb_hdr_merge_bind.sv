// Merge checker binding

bind sqb_hdr_merge sqb_hdr_merge_chk #(
    .LATENCY(LATENCY)
) u_merge_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_valid (slot.valid),
    .slot_pos   (slot.pos),
    .lin_valid  (lin.valid),
    .lin_pos    (lin.pos),
    .count_valid(count.valid)
);

bind sqb_hdr_merge_stage sqb_hdr_merge_stage_chk #(
    .THRESHOLD_W(THRESHOLD_W),
    .WEIGHTED_W (WEIGHTED_W),
    .SUM_W      (SUM_W)
) u_merge_stage_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .curve_valid   (valid_pipe[3]),
    .weight_value  (weight_value),
    .ghost_value   (ghost_value),
    .longer_ratio  (longer_ratio),
    .diff          (magnitude_diff),
    .product_valid (valid_pipe[5]),
    .threshold     (threshold),
    .curve_weighted(curve_weighted),
    .sum_valid     (valid_pipe[6]),
    .sum           (sum)
);
