// Denoise checker binding

bind sqb_hdr_denoise sqb_hdr_denoise_chk #(
    .LATENCY(LATENCY)
) u_denoise_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (cfg.start),
    .win_valid(win.valid),
    .win_pos  (win.pos),
    .out_valid(out.valid),
    .out_pos  (out.pos)
);
