// HDR read and write DMA with flat ports

module sqb_hdr_dma_flat
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Running frame
    input frame_t cfg_frame,
    input logic   cfg_start,
    input logic   cfg_active,

    // Read DMA control
    input logic rd_start,
    input logic rd_stop,
    output logic rd_idle,
    output logic rd_error,
    output stream_e rd_error_stream,
    output logic [1:0] rd_error_resp,

    // Write DMA control
    input logic wr_start,
    input logic wr_stop,
    output logic wr_credit,
    output logic wr_done,
    output logic wr_idle,
    output logic wr_error,
    output stream_e wr_error_stream,
    output logic [1:0] wr_error_resp,

    // Read streams
    output logic px_e0_valid,
    output logic [PIX_W-1:0] px_e0_data,
    input logic px_e0_take,
    output logic px_e1_valid,
    output logic [PIX_W-1:0] px_e1_data,
    input logic px_e1_take,
    output logic px_e2_valid,
    output logic [PIX_W-1:0] px_e2_data,
    input logic px_e2_take,
    output logic px_ref_valid,
    output logic [PIX_W-1:0] px_ref_data,
    input logic px_ref_take,

    // Output pixels
    input logic out_valid,
    input out_pos_t out_pos,
    input logic [PIX_W-1:0] out_pixel,

    // Statistics beats
    input logic stats_valid,
    output logic stats_ready,
    input logic [AXI_DW-1:0] stats_data,
    input logic stats_last,

    // Memory port
    output logic [AXI_AW-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_AW-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_rd_if rd ();
  sqb_hdr_wr_if wr ();
  sqb_hdr_px_if px_e0 ();
  sqb_hdr_px_if px_e1 ();
  sqb_hdr_px_if px_e2 ();
  sqb_hdr_px_if px_ref ();
  sqb_hdr_out_if out ();
  sqb_hdr_stats_if stats ();

  // Drive the unit inputs
  assign cfg.frame = cfg_frame;
  assign cfg.start = cfg_start;
  assign cfg.active = cfg_active;
  assign rd.start = rd_start;
  assign rd.stop = rd_stop;
  assign wr.start = wr_start;
  assign wr.stop = wr_stop;
  assign px_e0.take = px_e0_take;
  assign px_e1.take = px_e1_take;
  assign px_e2.take = px_e2_take;
  assign px_ref.take = px_ref_take;
  assign out.valid = out_valid;
  assign out.pos = out_pos;
  assign out.pixel = out_pixel;
  assign stats.valid = stats_valid;
  assign stats.data = stats_data;
  assign stats.last = stats_last;

  sqb_hdr_dma_rd u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg.unit),
      .rd           (rd.dma),
      .px_e0        (px_e0.stream),
      .px_e1        (px_e1.stream),
      .px_e2        (px_e2.stream),
      .px_ref       (px_ref.stream),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  sqb_hdr_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg.unit),
      .wr           (wr.dma),
      .out          (out.sink),
      .stats        (stats.dma),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // Return the unit outputs
  assign rd_idle = rd.idle;
  assign rd_error = rd.error;
  assign rd_error_stream = rd.error_stream;
  assign rd_error_resp = rd.error_resp;
  assign wr_credit = wr.credit;
  assign wr_done = wr.done;
  assign wr_idle = wr.idle;
  assign wr_error = wr.error;
  assign wr_error_stream = wr.error_stream;
  assign wr_error_resp = wr.error_resp;
  assign px_e0_valid = px_e0.valid;
  assign px_e0_data = px_e0.data;
  assign px_e1_valid = px_e1.valid;
  assign px_e1_data = px_e1.data;
  assign px_e2_valid = px_e2.valid;
  assign px_e2_data = px_e2.data;
  assign px_ref_valid = px_ref.valid;
  assign px_ref_data = px_ref.data;
  assign stats_ready = stats.ready;
endmodule
