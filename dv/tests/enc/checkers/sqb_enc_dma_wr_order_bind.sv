// Write DMA burst checker binding

bind sqb_enc_dma_wr sqb_enc_dma_wr_order_chk u_dma_wr_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
