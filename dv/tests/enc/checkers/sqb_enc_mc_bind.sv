// Encoder motion compensation checker binding

bind sqb_enc_mc sqb_enc_mc_chk u_mc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .frame_start(frame.start),
    .cmd_valid  (mc.cmd_valid),
    .cmd_ready  (mc.cmd_ready),
    .cmd_chroma (mc.cmd_chroma),
    .cmd_mv     (mc.cmd_mv),
    .cmd_mx     (mc.cmd_mx),
    .cmd_my     (mc.cmd_my),
    .pred_valid (mc.pred_valid),
    .pred_row   (mc.pred_row),
    .pred_last  (mc.pred_last)
);
