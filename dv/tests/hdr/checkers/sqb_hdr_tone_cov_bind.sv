// Tone cover binding

bind sqb_hdr_tone sqb_hdr_tone_cov u_tone_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lin.valid && !lin.pos.flush),
    .index(index_next)
);
