// Entropy coder cover binding

bind sqb_enc_cavlc sqb_enc_cavlc_cov u_cavlc_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .header_read  (state == MB_HEADER),
    .header       (row_header),
    .p_frame      (is_p),
    .end_skip     ((state == MB_END_SKIP) && advance),
    .last_in_frame(header.last_in_frame),
    .qp_delta     ((state == MB_QP_DELTA) && advance),
    .qp           (header.qp),
    .qp_pred      (qp_pred)
);
