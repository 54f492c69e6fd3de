// Encoder read DMA checker binding

bind sqb_enc_dma_rd sqb_enc_dma_rd_chk u_dma_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .tag_valid    (tag_valid),
    .rsp_valid    ({rd_side.rsp_valid, rd_src.rsp_valid, rd_win.rsp_valid}),
    .req_valid    ({rd_side.req_valid, rd_src.req_valid, rd_win.req_valid}),
    .req_ready    ({rd_side.req_ready, rd_src.req_ready, rd_win.req_ready})
);
