// Snoqualmie-BNN top level

module sqb_top
  import sqb_pkg::*;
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

  logic soft_reset;
  logic core_rst_n;

  sqb_job_if job_bus ();
  sqb_ctrl_if ctrl_bus ();
  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_vec_if vec_bus ();
  sqb_wrow_if wrow_bus ();
  sqb_sum_if sum_bus ();
  sqb_dst_if dst_bus ();
  sqb_dbg_if dbg_bus ();
  sqb_wload_if wload_bus ();
  sqb_wload_if tload_bus ();
  sqb_dma_err_if dma_err_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(OPC_AW),
      .DATA_W(OPC_BITS)
  ) opc_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(THR_AW),
      .DATA_W(THR_BITS)
  ) thr_bus ();
  sqb_dma_rd_if desc_rd_bus ();
  sqb_dma_rd_if slot_rd_bus ();
  sqb_dma_rd_if luma_rd_bus ();
  sqb_dma_rd_if wt_rd_bus ();
  sqb_dma_wr_if evt_wr_bus ();
  sqb_dma_wr_if cand_wr_bus ();

  // Soft reset holds the core while the host port sequences it
  assign core_rst_n = rst_n && !soft_reset;

  sqb_host u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_reset    (soft_reset),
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
      .irq           (irq),
      .job           (job_bus.host),
      .ctrl          (ctrl_bus.host),
      .opc_rd        (opc_bus.table_side),
      .thr_rd        (thr_bus.table_side),
      .dbg           (dbg_bus.host),
      .desc_rd       (desc_rd_bus.client),
      .slot_rd       (slot_rd_bus.client),
      .evt_wr        (evt_wr_bus.client)
  );

  sqb_seq u_seq (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .job    (job_bus.seq),
      .ctrl   (ctrl_bus.seq),
      .opc_rd (opc_bus.client),
      .layer  (layer_bus.seq),
      .issue  (issue_bus.seq),
      .wload  (wload_bus.seq),
      .tload  (tload_bus.seq),
      .dma_err(dma_err_bus.seq)
  );

  sqb_dma u_dma (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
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
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .desc_rd      (desc_rd_bus.dma),
      .slot_rd      (slot_rd_bus.dma),
      .luma_rd      (luma_rd_bus.dma),
      .wt_rd        (wt_rd_bus.dma),
      .evt_wr       (evt_wr_bus.dma),
      .cand_wr      (cand_wr_bus.dma),
      .layer        (layer_bus.dma),
      .dma_err      (dma_err_bus.dma),
      .ctrl         (ctrl_bus.dma)
  );

  sqb_spad u_spad (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .layer  (layer_bus.spad),
      .issue  (issue_bus.sink),
      .vec    (vec_bus.gather),
      .dst    (dst_bus.spad),
      .dbg    (dbg_bus.spad),
      .luma_rd(luma_rd_bus.client)
  );

  sqb_wbuf u_wbuf (
      .clk  (clk),
      .rst_n(core_rst_n),
      .layer(layer_bus.wbuf),
      .issue(issue_bus.sink),
      .wload(wload_bus.unit),
      .wt_rd(wt_rd_bus.client),
      .wrow (wrow_bus.wbuf)
  );

  sqb_array u_array (
      .clk  (clk),
      .rst_n(core_rst_n),
      .layer(layer_bus.array),
      .vec  (vec_bus.array),
      .wrow (wrow_bus.array),
      .sum  (sum_bus.array)
  );

  sqb_post u_post (
      .clk    (clk),
      .rst_n  (core_rst_n),
      .layer  (layer_bus.post),
      .ctrl   (ctrl_bus.post),
      .sum    (sum_bus.post),
      .tload  (tload_bus.unit),
      .thr_rd (thr_bus.client),
      .dst    (dst_bus.post),
      .cand_wr(cand_wr_bus.client)
  );
endmodule
