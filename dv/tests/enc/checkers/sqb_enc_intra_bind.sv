// Encoder intra prediction checker binding

bind sqb_enc_intra sqb_enc_intra_chk u_intra_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_start (frame.start),
    .mb_start    (intra.mb_start),
    .nb_valid    (intra.nb_valid),
    .req_valid   (intra.req_valid),
    .req_ready   (intra.req_ready),
    .req_kind    (intra.req_kind),
    .req_mode    (intra.req_mode),
    .req_block   (intra.req_block),
    .pred_valid  (intra.pred_valid),
    .pred_row    (intra.pred_row),
    .pred_last   (intra.pred_last),
    .blk_valid   (intra.blk_valid),
    .commit_valid(intra.commit_valid)
);
