// HDR DMA checker bindings

bind sqb_hdr_dma_rd sqb_hdr_dma_chk u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .start(rd.start),
    .stop(rd.stop),
    .idle(rd.idle),
    .error(rd.error),
    .grant(grant),
    .size(size),
    .beat(beat),
    .beat_last(beat_last),
    .beat_stream(head.stream),
    .tag_push(any_grant),
    .tag_ready(tag_ready),
    .tag_valid(tag_valid),
    .push_valid(push_valid),
    .held(held),
    .head_ready({
      u_stream_ref.head_ready,
      u_stream_e2.head_ready,
      u_stream_e1.head_ready,
      u_stream_e0.head_ready
    }),
    .head_push({
      u_stream_ref.read_pending,
      u_stream_e2.read_pending,
      u_stream_e1.read_pending,
      u_stream_e0.read_pending
    }),
    .take({u_stream_ref.take, u_stream_e2.take, u_stream_e1.take, u_stream_e0.take})
);

bind sqb_hdr_dma_wr sqb_hdr_dma_wr_chk u_dma_wr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .start        (wr.start),
    .stop         (wr.stop),
    .idle         (wr.idle),
    .done         (wr.done),
    .error        (wr.error),
    .credit       (wr.credit),
    .stats_valid  (stats.valid),
    .stats_ready  (stats.ready),
    .stats_last   (stats.last),
    .held         (held),
    .head_ready   (head_ready),
    .head_push    (read_pending)
);
