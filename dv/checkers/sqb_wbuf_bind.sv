// Weight buffer checker binding

bind sqb_wbuf sqb_wbuf_chk u_wbuf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (layer.flush),
    .issue_valid     (issue.valid),
    .issue_slot      (issue.cmd.slot),
    .issue_group_last(issue.cmd.group_last),
    .wrow_valid      (wrow.valid),
    .load_valid      (wload.valid),
    .load_ready      (wload.ready),
    .load_slot       (wload.slot),
    .load_addr       (wload.addr),
    .load_rows       (wload.rows),
    .loaded          (wload.loaded),
    .released        (wload.released),
    .req_valid       (wt_rd.req_valid),
    .req_ready       (wt_rd.req_ready),
    .req_addr        (wt_rd.req_addr),
    .req_beats       (wt_rd.req_beats),
    .rsp_valid       (wt_rd.rsp_valid),
    .read_enable     (read_enable),
    .wbuf_idle       (layer.wbuf_idle)
);
