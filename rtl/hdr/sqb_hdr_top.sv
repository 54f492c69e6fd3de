// HDR and denoise block top

module sqb_hdr_top
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic [AXIL_DW/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AXIL_DW-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // Memory port
    output logic [AXI_IDW-1:0] m_axi_awid,
    output logic [AXI_AW-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic [AXI_IDW-1:0] m_axi_arid,
    output logic [AXI_AW-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_IDW-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // Interrupt
    output logic irq
);
  sqb_hdr_queue_if queue ();
  sqb_hdr_ctl_if ctl ();
  sqb_hdr_table_if table_bus ();
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_px_if px_e0 ();
  sqb_hdr_px_if px_e1 ();
  sqb_hdr_px_if px_e2 ();
  sqb_hdr_px_if px_ref ();
  sqb_hdr_slot_if slot ();
  sqb_hdr_count_if count ();
  sqb_hdr_lin_if lin ();
  sqb_hdr_tone_if tone ();
  sqb_hdr_win_if win ();
  sqb_hdr_out_if out ();
  sqb_hdr_rd_if rd ();
  sqb_hdr_wr_if wr ();
  sqb_hdr_stats_if stats ();

  // Fixed burst attributes: one ID, 16-byte beats, INCR, normal non-cacheable bufferable
  assign m_axi_awid = '0;
  assign m_axi_awsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_arid = '0;
  assign m_axi_arsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // Host port
  sqb_hdr_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .queue         (queue),
      .ctl           (ctl),
      .table_bus     (table_bus),
      .irq           (irq)
  );

  sqb_hdr_curves u_curves (
      .clk      (clk),
      .rst_n    (rst_n),
      .table_bus(table_bus),
      .cfg      (cfg),
      .curve    (curve)
  );

  // Frame control
  sqb_hdr_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .queue (queue),
      .ctl   (ctl),
      .cfg   (cfg),
      .px_e0 (px_e0),
      .px_e1 (px_e1),
      .px_e2 (px_e2),
      .px_ref(px_ref),
      .slot  (slot),
      .rd    (rd),
      .wr    (wr)
  );

  // DMA
  sqb_hdr_dma_rd u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .rd           (rd),
      .px_e0        (px_e0),
      .px_e1        (px_e1),
      .px_e2        (px_e2),
      .px_ref       (px_ref),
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
      .cfg          (cfg),
      .wr           (wr),
      .out          (out),
      .stats        (stats),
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

  // Pixel pipeline
  sqb_hdr_merge u_merge (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .curve(curve),
      .slot (slot),
      .lin  (lin),
      .count(count)
  );

  sqb_hdr_tone u_tone (
      .clk  (clk),
      .rst_n(rst_n),
      .curve(curve),
      .lin  (lin),
      .tone (tone)
  );

  sqb_hdr_window u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tone (tone),
      .win  (win)
  );

  sqb_hdr_denoise u_denoise (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .curve(curve),
      .win  (win),
      .out  (out)
  );

  sqb_hdr_stats u_stats (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .count(count),
      .out  (out),
      .stats(stats)
  );
endmodule
