// Encoder side-information fetch checker binding

bind sqb_enc_side sqb_enc_side_chk u_side_chk (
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
    .side_valid   (side.valid),
    .side_ready   (side.ready),
    .side_rec     (side.rec),
    .fifo_ready   (fifo_ready)
);
