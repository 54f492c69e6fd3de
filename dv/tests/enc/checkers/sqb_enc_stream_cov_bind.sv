// Stream writer cover binding

bind sqb_enc_stream sqb_enc_stream_cov u_stream_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .escape     (ep_escape && ep_out_take),
    .overflow   (out.overflow),
    .stop       (frame.stop),
    .buffer_full(!fifo_in_ready)
);
