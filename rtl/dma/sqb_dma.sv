// DMA unit

module sqb_dma
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    // Clients
    sqb_dma_rd_if.dma desc_rd,
    sqb_dma_rd_if.dma slot_rd,
    sqb_dma_rd_if.dma luma_rd,
    sqb_dma_rd_if.dma wt_rd,
    sqb_dma_wr_if.dma evt_wr,
    sqb_dma_wr_if.dma cand_wr,

    // Teardown, errors and soft reset
    sqb_layer_if.dma layer,
    sqb_dma_err_if.dma dma_err,
    sqb_ctrl_if.dma ctrl
);
  logic rd_job_idle;
  logic rd_axi_idle;
  logic rd_err_valid;
  client_e rd_err_client;
  logic [1:0] rd_err_resp;
  logic wr_job_idle;
  logic wr_axi_idle;
  logic wr_err_valid;
  logic wr_err_ready;
  client_e wr_err_client;
  logic [1:0] wr_err_resp;

  sqb_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .desc_rd      (desc_rd),
      .slot_rd      (slot_rd),
      .luma_rd      (luma_rd),
      .wt_rd        (wt_rd),
      .flush        (layer.flush),
      .quiesce      (ctrl.quiesce),
      .job_idle     (rd_job_idle),
      .axi_idle     (rd_axi_idle),
      .err_valid    (rd_err_valid),
      .err_client   (rd_err_client),
      .err_resp     (rd_err_resp)
  );

  sqb_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .evt_wr       (evt_wr),
      .cand_wr      (cand_wr),
      .flush        (layer.flush),
      .quiesce      (ctrl.quiesce),
      .job_idle     (wr_job_idle),
      .axi_idle     (wr_axi_idle),
      .err_valid    (wr_err_valid),
      .err_ready    (wr_err_ready),
      .err_client   (wr_err_client),
      .err_resp     (wr_err_resp)
  );

  assign layer.dma_idle = rd_job_idle && wr_job_idle;
  assign ctrl.axi_idle  = rd_axi_idle && wr_axi_idle;

  // Merge errors, reads first, while the write side holds its own
  assign wr_err_ready   = !rd_err_valid;
  assign dma_err.valid  = rd_err_valid || wr_err_valid;
  assign dma_err.client = rd_err_valid ? rd_err_client : wr_err_client;
  assign dma_err.resp   = rd_err_valid ? rd_err_resp : wr_err_resp;
endmodule
