// Encoder mode decision checker binding

bind sqb_enc_decide sqb_enc_decide_chk u_decide_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (frame.start),
    .mb_valid     (mb.valid),
    .mb_ready     (mb.ready),
    .mb_mx        (mb.pos.mx),
    .mb_done      (mb.done),
    .coef_wr_valid(coef.wr_valid),
    .coef_commit  (coef.commit),
    .coef_space   (coef.space),
    .rec_wr_valid (rec.wr_valid),
    .rec_wr_chroma(rec.wr_chroma),
    .rec_wr_row   (rec.wr_row),
    .rec_wr_mx    (rec.wr_mx),
    .rec_commit   (rec.commit),
    .rec_space    (rec.space),
    .intra_commit (intra.commit_valid)
);
