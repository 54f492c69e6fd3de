// Post-processing checker binding

bind sqb_post sqb_post_chk u_post_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (layer.flush),
    .layer_start   (layer.layer_start),
    .score_mode    (score_mode),
    .out_w         (layer.cfg.out_w),
    .out_h         (layer.cfg.out_h),
    .groups        (layer.cfg.groups),
    .sum_valid     (sum.valid),
    .sum_layer_last(sum.tag.layer_last),
    .credit_ret    (layer.credit_ret),
    .post_idle     (layer.post_idle),
    .queue_push    (u_pack.entry_valid),
    .queue_ready   (u_pack.fifo_ready),
    .dst_valid     (dst.valid),
    .dst_ready     (dst.ready),
    .dst_bank      (dst.bank),
    .dst_enable    (dst.enable),
    .dst_line      (dst.line),
    .dst_mask      (dst.mask),
    .cand_count    (layer.cand_count),
    .cand_req_valid(cand_wr.req_valid),
    .cand_req_ready(cand_wr.req_ready),
    .cand_req_addr (cand_wr.req_addr)
);
