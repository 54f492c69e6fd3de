// HDR DMA cover bindings

bind sqb_hdr_dma_rd sqb_hdr_dma_cov u_dma_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (rd.start),
    .grant      (any_grant),
    .size       (grant_size),
    .split      (|(grant & ~row_done) && grant_size != BURST_W'(MAX_BURST)),
    .outstanding(tag_count),
    .beat       (beat),
    .beat_bad   (beat_bad),
    .halt       (halt),
    .discarding ({
      u_stream_ref.discarding,
      u_stream_e2.discarding,
      u_stream_e1.discarding,
      u_stream_e0.discarding
    })
);

bind sqb_hdr_dma_wr sqb_hdr_dma_wr_cov u_dma_wr_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant       (grant),
    .stats_phase (stats_phase),
    .size        (size),
    .split       (!row_done && size != BURST_W'(MAX_BURST)),
    .pending     (out_pending + stats_pending),
    .w_take      (w_take),
    .w_stats     (wtag.stats),
    .w_strobe    (m_axi_wstrb),
    .drain       (drain),
    .record_valid(stats.valid),
    .record_ready(stats.ready)
);
