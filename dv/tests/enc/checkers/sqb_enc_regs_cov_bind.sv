// Encoder register port cover binding

bind sqb_enc_regs sqb_enc_regs_cov u_regs_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_request  (push_request),
    .push_reason   (push_reason_e'(u_queue.push_reason)),
    .push_accept   (u_queue.push_accept),
    .take          (take),
    .level         (level),
    .depth         (2'(QUEUE_DEPTH)),
    .write_response(s_axil_bvalid && s_axil_bready),
    .write_resp    (s_axil_bresp),
    .read_response (s_axil_rvalid && s_axil_rready),
    .read_resp     (s_axil_rresp),
    .irq           (irq),
    .mb_valid      (stat.mb_valid),
    .mb_kind       (stat.mb_kind),
    .dropped       (stat.dropped)
);
