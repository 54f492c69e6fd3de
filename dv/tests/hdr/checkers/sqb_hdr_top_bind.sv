// HDR block checker binding

bind sqb_hdr_top sqb_hdr_top_chk u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .take         (queue.valid && queue.ready),
    .finish       (ctl.done || ctl.error || ctl.abort_done),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
