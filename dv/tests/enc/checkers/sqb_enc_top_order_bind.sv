// Frame order checker binding

bind sqb_enc_top sqb_enc_top_order_chk u_top_order_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (frame.start),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
