// Write engine against its m26 copy

module sqb_dma_wr_miter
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
    input logic err_ready
);
  localparam int unsigned COPIES = 2;

  logic [COPIES-1:0][AXI_AW-1:0] awaddr;
  logic [COPIES-1:0][7:0] awlen;
  logic [COPIES-1:0][2:0] awsize;
  logic [COPIES-1:0][1:0] awburst;
  logic [COPIES-1:0] awvalid;
  logic [COPIES-1:0][AXI_DW-1:0] wdata;
  logic [COPIES-1:0][AXI_STRBW-1:0] wstrb;
  logic [COPIES-1:0] wlast;
  logic [COPIES-1:0] wvalid;
  logic [COPIES-1:0] bready;
  logic [COPIES-1:0] evt_ready;
  logic [COPIES-1:0] evt_done;
  logic [COPIES-1:0][1:0] evt_resp;
  logic [COPIES-1:0] cand_ready;
  logic [COPIES-1:0] cand_done;
  logic [COPIES-1:0][1:0] cand_resp;
  logic [COPIES-1:0] job_idle;
  logic [COPIES-1:0] axi_idle;
  logic [COPIES-1:0] err_valid;
  logic [COPIES-1:0][1:0] err_resp;

  // Drive both copies from one set of client ports
  sqb_dma_wr_if evt_bus[COPIES] ();
  sqb_dma_wr_if cand_bus[COPIES] ();

  for (genvar c = 0; c < COPIES; c++) begin : g_bus
    assign evt_bus[c].req_valid = evt_valid;
    assign evt_bus[c].req_addr = evt_addr;
    assign evt_bus[c].req_beats = evt_beats;
    assign evt_bus[c].req_data = evt_data;
    assign evt_bus[c].req_strb = evt_strb;
    assign evt_ready[c] = evt_bus[c].req_ready;
    assign evt_done[c] = evt_bus[c].done;
    assign evt_resp[c] = evt_bus[c].done_resp;
    assign cand_bus[c].req_valid = cand_valid;
    assign cand_bus[c].req_addr = cand_addr;
    assign cand_bus[c].req_beats = cand_beats;
    assign cand_bus[c].req_data = cand_data;
    assign cand_bus[c].req_strb = cand_strb;
    assign cand_ready[c] = cand_bus[c].req_ready;
    assign cand_done[c] = cand_bus[c].done;
    assign cand_resp[c] = cand_bus[c].done_resp;
  end

  sqb_dma_wr u_design (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (),
      .m_axi_awaddr (awaddr[0]),
      .m_axi_awlen  (awlen[0]),
      .m_axi_awsize (awsize[0]),
      .m_axi_awburst(awburst[0]),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(awvalid[0]),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (wdata[0]),
      .m_axi_wstrb  (wstrb[0]),
      .m_axi_wlast  (wlast[0]),
      .m_axi_wvalid (wvalid[0]),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (bready[0]),
      .evt_wr       (evt_bus[0]),
      .cand_wr      (cand_bus[0]),
      .flush        (flush),
      .quiesce      (quiesce),
      .job_idle     (job_idle[0]),
      .axi_idle     (axi_idle[0]),
      .err_valid    (err_valid[0]),
      .err_ready    (err_ready),
      .err_client   (),
      .err_resp     (err_resp[0])
  );

  sqb_dma_wr_mutant u_mutant (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (),
      .m_axi_awaddr (awaddr[1]),
      .m_axi_awlen  (awlen[1]),
      .m_axi_awsize (awsize[1]),
      .m_axi_awburst(awburst[1]),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(awvalid[1]),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (wdata[1]),
      .m_axi_wstrb  (wstrb[1]),
      .m_axi_wlast  (wlast[1]),
      .m_axi_wvalid (wvalid[1]),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (bready[1]),
      .evt_wr       (evt_bus[1]),
      .cand_wr      (cand_bus[1]),
      .flush        (flush),
      .quiesce      (quiesce),
      .job_idle     (job_idle[1]),
      .axi_idle     (axi_idle[1]),
      .err_valid    (err_valid[1]),
      .err_ready    (err_ready),
      .err_client   (),
      .err_resp     (err_resp[1])
  );

  // Start both copies from reset
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Compare every output, and each payload while its valid is high
  // The payload registers are not reset, so each copy starts them at its own value.
  always_comb begin
    if (started) begin
      assert (awvalid[0] == awvalid[1]);
      assert (wvalid[0] == wvalid[1]);
      assert (wlast[0] == wlast[1]);
      assert (bready[0] == bready[1]);
      assert (evt_ready[0] == evt_ready[1]);
      assert (cand_ready[0] == cand_ready[1]);
      assert (evt_done[0] == evt_done[1]);
      assert (cand_done[0] == cand_done[1]);
      assert (job_idle[0] == job_idle[1]);
      assert (axi_idle[0] == axi_idle[1]);
      assert (err_valid[0] == err_valid[1]);
      assert (awaddr[0] == awaddr[1]);
      assert (awlen[0] == awlen[1]);
      assert (awsize[0] == awsize[1]);
      assert (awburst[0] == awburst[1]);
      if (wvalid[0]) assert (wdata[0] == wdata[1]);
      if (wvalid[0]) assert (wstrb[0] == wstrb[1]);
      if (evt_done[0]) assert (evt_resp[0] == evt_resp[1]);
      if (cand_done[0]) assert (cand_resp[0] == cand_resp[1]);
      if (err_valid[0]) assert (err_resp[0] == err_resp[1]);
    end
  end
endmodule
