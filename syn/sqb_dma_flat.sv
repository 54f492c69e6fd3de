// DMA engine with flat ports

module sqb_dma_flat
  import sqb_pkg::*;
#(
    localparam int unsigned WR_BEATS = 4
) (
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

    // Descriptor reads
    input logic desc_req_valid,
    output logic desc_req_ready,
    input logic [AXI_AW-1:0] desc_req_addr,
    input logic [REQ_BEATS_W-1:0] desc_req_beats,
    output logic desc_rsp_valid,
    output logic [AXI_DW-1:0] desc_rsp_data,
    output logic desc_done,
    output logic desc_done_err,
    output logic [1:0] desc_done_resp,

    // Slot reads
    input logic slot_req_valid,
    output logic slot_req_ready,
    input logic [AXI_AW-1:0] slot_req_addr,
    input logic [REQ_BEATS_W-1:0] slot_req_beats,
    output logic slot_rsp_valid,
    output logic [AXI_DW-1:0] slot_rsp_data,
    output logic slot_done,
    output logic slot_done_err,
    output logic [1:0] slot_done_resp,

    // Luma reads
    input logic luma_req_valid,
    output logic luma_req_ready,
    input logic [AXI_AW-1:0] luma_req_addr,
    input logic [REQ_BEATS_W-1:0] luma_req_beats,
    output logic luma_rsp_valid,
    output logic [AXI_DW-1:0] luma_rsp_data,
    output logic luma_done,
    output logic luma_done_err,
    output logic [1:0] luma_done_resp,

    // Weight reads
    input logic wt_req_valid,
    output logic wt_req_ready,
    input logic [AXI_AW-1:0] wt_req_addr,
    input logic [REQ_BEATS_W-1:0] wt_req_beats,
    output logic wt_rsp_valid,
    output logic [AXI_DW-1:0] wt_rsp_data,
    output logic wt_done,
    output logic wt_done_err,
    output logic [1:0] wt_done_resp,

    // Event writes
    input logic evt_wr_req_valid,
    output logic evt_wr_req_ready,
    input logic [AXI_AW-1:0] evt_wr_req_addr,
    input logic [2:0] evt_wr_req_beats,
    input logic [WR_BEATS-1:0][AXI_DW-1:0] evt_wr_req_data,
    input logic [WR_BEATS-1:0][AXI_STRBW-1:0] evt_wr_req_strb,
    output logic evt_wr_done,
    output logic [1:0] evt_wr_done_resp,

    // Candidate writes
    input logic cand_wr_req_valid,
    output logic cand_wr_req_ready,
    input logic [AXI_AW-1:0] cand_wr_req_addr,
    input logic [2:0] cand_wr_req_beats,
    input logic [WR_BEATS-1:0][AXI_DW-1:0] cand_wr_req_data,
    input logic [WR_BEATS-1:0][AXI_STRBW-1:0] cand_wr_req_strb,
    output logic cand_wr_done,
    output logic [1:0] cand_wr_done_resp,

    // Teardown, errors and soft reset
    input  logic          layer_flush,
    output logic          dma_idle,
    output logic          dma_err_valid,
    output client_e       dma_err_client,
    output logic    [1:0] dma_err_resp,
    input  logic          ctrl_quiesce,
    output logic          axi_idle
);

  sqb_dma_rd_if desc_bus ();
  sqb_dma_rd_if slot_bus ();
  sqb_dma_rd_if luma_bus ();
  sqb_dma_rd_if wt_bus ();
  sqb_dma_wr_if evt_bus ();
  sqb_dma_wr_if cand_bus ();
  sqb_layer_if layer_bus ();
  sqb_dma_err_if dma_err_bus ();
  sqb_ctrl_if ctrl_bus ();

  // Drive the read requests
  assign desc_bus.req_valid = desc_req_valid;
  assign desc_bus.req_addr = desc_req_addr;
  assign desc_bus.req_beats = desc_req_beats;
  assign slot_bus.req_valid = slot_req_valid;
  assign slot_bus.req_addr = slot_req_addr;
  assign slot_bus.req_beats = slot_req_beats;
  assign luma_bus.req_valid = luma_req_valid;
  assign luma_bus.req_addr = luma_req_addr;
  assign luma_bus.req_beats = luma_req_beats;
  assign wt_bus.req_valid = wt_req_valid;
  assign wt_bus.req_addr = wt_req_addr;
  assign wt_bus.req_beats = wt_req_beats;

  // Drive the write requests
  assign evt_bus.req_valid = evt_wr_req_valid;
  assign evt_bus.req_addr = evt_wr_req_addr;
  assign evt_bus.req_beats = evt_wr_req_beats;
  assign evt_bus.req_data = evt_wr_req_data;
  assign evt_bus.req_strb = evt_wr_req_strb;
  assign cand_bus.req_valid = cand_wr_req_valid;
  assign cand_bus.req_addr = cand_wr_req_addr;
  assign cand_bus.req_beats = cand_wr_req_beats;
  assign cand_bus.req_data = cand_wr_req_data;
  assign cand_bus.req_strb = cand_wr_req_strb;

  // Drive teardown and soft reset
  assign layer_bus.flush = layer_flush;
  assign ctrl_bus.quiesce = ctrl_quiesce;

  sqb_dma u_dma (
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
      .desc_rd      (desc_bus.dma),
      .slot_rd      (slot_bus.dma),
      .luma_rd      (luma_bus.dma),
      .wt_rd        (wt_bus.dma),
      .evt_wr       (evt_bus.dma),
      .cand_wr      (cand_bus.dma),
      .layer        (layer_bus.dma),
      .dma_err      (dma_err_bus.dma),
      .ctrl         (ctrl_bus.dma)
  );

  // Return the read responses
  assign desc_req_ready = desc_bus.req_ready;
  assign desc_rsp_valid = desc_bus.rsp_valid;
  assign desc_rsp_data = desc_bus.rsp_data;
  assign desc_done = desc_bus.done;
  assign desc_done_err = desc_bus.done_err;
  assign desc_done_resp = desc_bus.done_resp;
  assign slot_req_ready = slot_bus.req_ready;
  assign slot_rsp_valid = slot_bus.rsp_valid;
  assign slot_rsp_data = slot_bus.rsp_data;
  assign slot_done = slot_bus.done;
  assign slot_done_err = slot_bus.done_err;
  assign slot_done_resp = slot_bus.done_resp;
  assign luma_req_ready = luma_bus.req_ready;
  assign luma_rsp_valid = luma_bus.rsp_valid;
  assign luma_rsp_data = luma_bus.rsp_data;
  assign luma_done = luma_bus.done;
  assign luma_done_err = luma_bus.done_err;
  assign luma_done_resp = luma_bus.done_resp;
  assign wt_req_ready = wt_bus.req_ready;
  assign wt_rsp_valid = wt_bus.rsp_valid;
  assign wt_rsp_data = wt_bus.rsp_data;
  assign wt_done = wt_bus.done;
  assign wt_done_err = wt_bus.done_err;
  assign wt_done_resp = wt_bus.done_resp;

  // Return the write responses
  assign evt_wr_req_ready = evt_bus.req_ready;
  assign evt_wr_done = evt_bus.done;
  assign evt_wr_done_resp = evt_bus.done_resp;
  assign cand_wr_req_ready = cand_bus.req_ready;
  assign cand_wr_done = cand_bus.done;
  assign cand_wr_done_resp = cand_bus.done_resp;

  // Return the status
  assign dma_idle = layer_bus.dma_idle;
  assign dma_err_valid = dma_err_bus.valid;
  assign dma_err_client = dma_err_bus.client;
  assign dma_err_resp = dma_err_bus.resp;
  assign axi_idle = ctrl_bus.axi_idle;
endmodule
