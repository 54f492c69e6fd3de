// Read DMA burst and routing checker binding

bind sqb_enc_dma_rd sqb_enc_dma_rd_order_chk u_dma_rd_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (frame.start),
    .stop         (frame.stop),
    .granted      ({rd_side.req_ready, rd_src.req_ready, rd_win.req_ready}),
    .routed       ({rd_side.rsp_valid, rd_src.rsp_valid, rd_win.rsp_valid}),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .rresp_error  (m_axi_rresp[1]),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);
