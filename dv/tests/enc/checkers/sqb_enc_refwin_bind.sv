// Encoder reference window checker binding

bind sqb_enc_refwin sqb_enc_refwin_chk u_refwin_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (frame.start),
    .frame_running(frame.running),
    .frame_stop   (frame.stop),
    .pos_addr     (fetch.pos.addr),
    .take         (fetch.take),
    .retire       (fetch.retire),
    .present      (fetch.present),
    .req_valid    (rd.req_valid),
    .req_ready    (rd.req_ready),
    .req_addr     (rd.req_addr),
    .req_beats    (rd.req_beats),
    .rsp_valid    (rd.rsp_valid),
    .rsp_last     (rd.rsp_last),
    .lookup_valid (win.req_valid),
    .mb_cols      (mb_cols),
    .cur_mx       (cur_mx),
    .cur_bank     (cur_bank),
    .land_bank    (land_bank)
);
