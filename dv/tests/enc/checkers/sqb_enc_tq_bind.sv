// Transform unit checker binding

bind sqb_enc_tq sqb_enc_tq_chk u_tq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (tq.in_valid),
    .in_ready       (tq.in_ready),
    .in_kind        (tq.in_kind),
    .in_block       (tq.in_block),
    .in_last        (tq.in_last),
    .in_qp          (tq.in_qp),
    .lvl_valid      (tq.lvl_valid),
    .lvl_row        (tq.lvl_row),
    .lvl_data       (tq.lvl_data),
    .rec_valid      (tq.rec_valid),
    .rec_block      (tq.rec_block),
    .hold_push      (hold_push),
    .hold_in_ready  (hold_in_ready),
    .dc_ready       (dc_ready),
    .luma_dc_value  (luma_dc_value),
    .chroma_dc_value(chroma_dc_value)
);
