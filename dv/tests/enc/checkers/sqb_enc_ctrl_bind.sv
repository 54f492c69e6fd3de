// Encoder frame control checker binding

bind sqb_enc_ctrl sqb_enc_ctrl_chk u_ctrl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frame_start  (frame.start),
    .frame_running(frame.running),
    .frame_stop   (frame.stop),
    .frame_done   (ctl.frame_done),
    .frame_error  (ctl.frame_error),
    .abort_done   (ctl.abort_done),
    .mb_valid     (mb.valid),
    .mb_ready     (mb.ready),
    .mb_done      (mb.done),
    .present      ({fetch_side.present, fetch_src.present, fetch_win.present}),
    .take         ({fetch_side.take, fetch_src.take, fetch_win.take}),
    .retire       ({fetch_side.retire, fetch_src.retire, fetch_win.retire}),
    .coef_commit  (coef.commit),
    .coef_taken   (coef.taken),
    .rd_idle      (err_rd.idle),
    .wr_idle      (err_wr.idle),
    .rd_error     (err_rd.error),
    .wr_error     (err_wr.error),
    .overflow     (out.overflow),
    .flushed      (out.flushed)
);
