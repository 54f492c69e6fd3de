// Denoise cover binding

bind sqb_hdr_denoise sqb_hdr_denoise_cov u_denoise_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .reference     (cfg.frame.ref_enable),
    .compare_valid (valid_pipe[4]),
    .distance      (p5_distance),
    .threshold     (p5_threshold),
    .include_valid (valid_pipe[5]),
    .include_count (include_count),
    .motion_clamped(|p6_motion_product[MOTION_PRODUCT_W-1:LEVEL_SHIFT+PIX_W]),
    .alpha_valid   (valid_pipe[10]),
    .alpha         (p11_alpha),
    .blend_valid   (valid_pipe[LATENCY-2]),
    .blend_low     (blend_out < 0),
    .blend_high    (blend_out > BLEND_OUT_W'(PIX_MAX))
);
