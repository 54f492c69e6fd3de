// Write engine with flat ports and the strobes masked by wvalid

module sqb_dma_wr_equiv
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared stimulus
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic evt_valid,
    input logic [AXI_AW-1:0] evt_addr,
    input logic [2:0] evt_beats,
    input logic [3:0][AXI_DW-1:0] evt_data,
    input logic [3:0][AXI_STRBW-1:0] evt_strb,
    input logic cand_valid,
    input logic [AXI_AW-1:0] cand_addr,
    input logic [2:0] cand_beats,
    input logic [3:0][AXI_DW-1:0] cand_data,
    input logic [3:0][AXI_STRBW-1:0] cand_strb,
    input logic flush,
    input logic quiesce,
    input logic err_ready,

    // Compared outputs
    output logic awvalid,
    output logic [AXI_AW-1:0] awaddr,
    output logic [7:0] awlen,
    output logic wvalid,
    output logic wlast,
    output logic [AXI_DW-1:0] wdata,
    output logic [AXI_STRBW-1:0] wstrb_sent,
    output logic bready,
    output logic evt_ready,
    output logic evt_done,
    output logic cand_ready,
    output logic cand_done,
    output logic job_idle,
    output logic axi_idle,
    output logic err_valid
);
  logic [AXI_STRBW-1:0] wstrb;

  sqb_dma_wr_if evt_bus ();
  sqb_dma_wr_if cand_bus ();

  assign evt_bus.req_valid = evt_valid;
  assign evt_bus.req_addr = evt_addr;
  assign evt_bus.req_beats = evt_beats;
  assign evt_bus.req_data = evt_data;
  assign evt_bus.req_strb = evt_strb;
  assign evt_ready = evt_bus.req_ready;
  assign evt_done = evt_bus.done;
  assign cand_bus.req_valid = cand_valid;
  assign cand_bus.req_addr = cand_addr;
  assign cand_bus.req_beats = cand_beats;
  assign cand_bus.req_data = cand_data;
  assign cand_bus.req_strb = cand_strb;
  assign cand_ready = cand_bus.req_ready;
  assign cand_done = cand_bus.done;

  sqb_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (bready),
      .evt_wr       (evt_bus),
      .cand_wr      (cand_bus),
      .flush        (flush),
      .quiesce      (quiesce),
      .job_idle     (job_idle),
      .axi_idle     (axi_idle),
      .err_valid    (err_valid),
      .err_ready    (err_ready),
      .err_client   (),
      .err_resp     ()
  );

  // Compare the strobes only on beats that are sent
  assign wstrb_sent = wvalid ? wstrb : '0;
endmodule
