// Scratchpad checker binding

bind sqb_spad sqb_spad_chk #(
    .FILL_BEATS(FILL_BEATS)
) u_spad_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (layer.flush),
    .idle              (layer.spad_idle),
    .issue_valid       (issue.valid),
    .issue_oy          (issue.cmd.oy),
    .vec_valid         (vec.valid),
    .word_live         (u_gather.s4_valid ? u_gather.s4_live : '0),
    .word_sub_bank     (u_gather.s4_sub_bank),
    .fetch_live        (u_plane_fetch.p3_valid ? u_plane_fetch.p3_word_ok : '0),
    .fetch_linear      (u_plane_fetch.p3_linear),
    .plane_read        (u_plane_gather.stage_valid[4]),
    .windows_ready     (u_plane_gather.ready_count),
    .walk_go           (u_plane_fetch.go),
    .walk_need         (u_plane_fetch.need_now),
    .walk_need_raw     (u_plane_fetch.need_raw),
    .walk_pass_end     (u_plane_fetch.pass_end),
    .req_valid         (luma_rd.req_valid),
    .rsp_valid         (luma_rd.rsp_valid),
    .fill_room         (u_luma_fill.fifo_in_ready),
    .fill_credits      (u_luma_fill.credits),
    .src_bank          (cfg.src),
    .dst_bank          (dst_bank),
    .gather_enable     (gather_enable),
    .dst_enable        (dst_enable),
    .dst_valid         (dst.valid),
    .dst_ready         (dst.ready),
    .dst_request_enable(dst.enable),
    .dbg_req           (dbg.req)
);
