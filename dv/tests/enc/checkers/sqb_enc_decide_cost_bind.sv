// Encoder candidate cost checker binding

bind sqb_enc_decide_cost sqb_enc_decide_cost_chk #(
    .CAND_SLOTS(CAND_SLOTS)
) u_cost_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .drop            (drop),
    .choose          (choose),
    .choose_step     (choose_step),
    .choose_found    (choose_found),
    .chosen          (chosen),
    .cand_eval       (cand_eval),
    .inter_win       (inter_win),
    .i16_win         (i16_win),
    .i4_win          (i4_win),
    .mc_valid        (mc_valid),
    .mc_ready        (mc_ready),
    .mc_mv           (mc_mv),
    .chroma_req_valid(chroma_req_valid),
    .chroma_req_mode (chroma_req_mode),
    .intra_ready     (intra_ready),
    .satd_valid      (satd1_valid),
    .satd_tag        (satd1_tag)
);
