// Encoder block top

module sqb_enc_top
  import sqb_enc_pkg::*;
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

  sqb_enc_queue_if queue ();
  sqb_enc_ctl_if ctl ();
  sqb_enc_stat_if stat ();
  sqb_enc_frame_if frame ();
  sqb_enc_mb_if mb ();
  sqb_enc_fetch_if fetch_win ();
  sqb_enc_fetch_if fetch_src ();
  sqb_enc_fetch_if fetch_side ();
  sqb_enc_rdreq_if rd_win ();
  sqb_enc_rdreq_if rd_src ();
  sqb_enc_rdreq_if rd_side ();
  sqb_enc_err_if err_rd ();
  sqb_enc_err_if err_wr ();
  sqb_enc_src_if src ();
  sqb_enc_side_if side ();
  sqb_enc_win_if win ();
  sqb_enc_mc_if mc ();
  sqb_enc_intra_if intra ();
  sqb_enc_rec_if rec ();
  sqb_enc_tq_if tq ();
  sqb_enc_coef_if coef ();
  sqb_enc_bits_if bits ();
  sqb_enc_out_if out ();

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
  sqb_enc_regs u_regs (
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
      .stat          (stat),
      .irq           (irq)
  );

  // Frame control
  sqb_enc_ctrl u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .queue     (queue),
      .ctl       (ctl),
      .frame     (frame),
      .mb        (mb),
      .fetch_win (fetch_win),
      .fetch_src (fetch_src),
      .fetch_side(fetch_side),
      .coef      (coef),
      .out       (out),
      .err_rd    (err_rd),
      .err_wr    (err_wr)
  );

  // Read DMA
  sqb_enc_dma_rd u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .rd_win       (rd_win),
      .rd_src       (rd_src),
      .rd_side      (rd_side),
      .err          (err_rd),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Write DMA and REC buffer
  sqb_enc_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .rec          (rec),
      .out          (out),
      .err          (err_wr),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // Reference window
  sqb_enc_refwin u_refwin (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch_win),
      .rd   (rd_win),
      .win  (win)
  );

  // Source buffer
  sqb_enc_srcbuf u_srcbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch_src),
      .rd   (rd_src),
      .src  (src)
  );

  // Side information
  sqb_enc_side u_side (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch_side),
      .rd   (rd_side),
      .side (side)
  );

  // Motion compensation
  sqb_enc_mc u_mc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .mc   (mc),
      .win  (win)
  );

  // Intra prediction and line store
  sqb_enc_intra u_intra (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .intra(intra),
      .rec  (rec)
  );

  // Mode decision
  sqb_enc_decide u_decide (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .mb   (mb),
      .src  (src),
      .side (side),
      .mc   (mc),
      .intra(intra),
      .tq   (tq),
      .rec  (rec),
      .coef (coef),
      .stat (stat)
  );

  // Transform and reconstruction
  sqb_enc_tq u_tq (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .tq   (tq)
  );

  // Entropy coder
  sqb_enc_cavlc u_cavlc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .coef (coef),
      .bits (bits),
      .stat (stat)
  );

  // Stream writer
  sqb_enc_stream u_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .bits (bits),
      .out  (out),
      .stat (stat)
  );
endmodule
