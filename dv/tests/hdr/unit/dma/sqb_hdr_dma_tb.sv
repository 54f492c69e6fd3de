// HDR DMA testbench harness

module sqb_hdr_dma_tb
  import sqb_hdr_pkg::*;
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

    // Frame settings
    input logic [DIM_W-1:0] frame_width,
    input logic [DIM_W-1:0] frame_height,
    input logic [1:0] frame_exposures,
    input logic frame_ref_enable,
    input logic [AXI_AW-1:0] e0_base,
    input logic [AXI_AW-1:0] e0_stride,
    input logic [AXI_AW-1:0] e1_base,
    input logic [AXI_AW-1:0] e1_stride,
    input logic [AXI_AW-1:0] e2_base,
    input logic [AXI_AW-1:0] e2_stride,
    input logic [AXI_AW-1:0] ref_base,
    input logic [AXI_AW-1:0] ref_stride,
    input logic [AXI_AW-1:0] out_base,
    input logic [AXI_AW-1:0] out_stride,
    input logic [AXI_AW-1:0] stats_base,

    // Read control
    input logic rd_start,
    input logic rd_stop,
    output logic rd_idle,
    output logic rd_error,
    output logic [2:0] rd_error_stream,
    output logic [1:0] rd_error_resp,

    // Write control
    input logic wr_start,
    input logic wr_stop,
    output logic wr_credit,
    output logic wr_done,
    output logic wr_idle,
    output logic wr_error,
    output logic [2:0] wr_error_stream,
    output logic [1:0] wr_error_resp,

    // Pixel heads
    output logic e0_valid,
    output logic [PIX_W-1:0] e0_data,
    input logic e0_take,
    output logic e1_valid,
    output logic [PIX_W-1:0] e1_data,
    input logic e1_take,
    output logic e2_valid,
    output logic [PIX_W-1:0] e2_data,
    input logic e2_take,
    output logic ref_valid,
    output logic [PIX_W-1:0] ref_data,
    input logic ref_take,

    // Output pixels
    input logic out_valid,
    input logic [X_W-1:0] out_x,
    input logic [Y_W-1:0] out_y,
    input logic [PIX_W-1:0] out_pixel,

    // Statistics record
    input logic stats_valid,
    output logic stats_ready,
    input logic [AXI_DW-1:0] stats_data,
    input logic stats_last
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

  // Fixed burst attributes, as at the top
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

  // Frame settings
  always_comb begin
    cfg.frame = '0;
    cfg.frame.width = frame_width;
    cfg.frame.height = frame_height;
    cfg.frame.exposures = frame_exposures;
    cfg.frame.ref_enable = frame_ref_enable;
    cfg.frame.base[STREAM_E0] = e0_base;
    cfg.frame.stride[STREAM_E0] = e0_stride;
    cfg.frame.base[STREAM_E1] = e1_base;
    cfg.frame.stride[STREAM_E1] = e1_stride;
    cfg.frame.base[STREAM_E2] = e2_base;
    cfg.frame.stride[STREAM_E2] = e2_stride;
    cfg.frame.base[STREAM_REF] = ref_base;
    cfg.frame.stride[STREAM_REF] = ref_stride;
    cfg.frame.base[STREAM_OUT] = out_base;
    cfg.frame.stride[STREAM_OUT] = out_stride;
    cfg.frame.stats_base = stats_base;
  end

  assign cfg.start = rd_start;
  assign cfg.active = 1'b1;

  // Frame control
  assign rd.start = rd_start;
  assign rd.stop = rd_stop;
  assign rd_idle = rd.idle;
  assign rd_error = rd.error;
  assign rd_error_stream = rd.error_stream;
  assign rd_error_resp = rd.error_resp;

  assign wr.start = wr_start;
  assign wr.stop = wr_stop;
  assign wr_credit = wr.credit;
  assign wr_done = wr.done;
  assign wr_idle = wr.idle;
  assign wr_error = wr.error;
  assign wr_error_stream = wr.error_stream;
  assign wr_error_resp = wr.error_resp;

  // Pixel heads
  assign e0_valid = px_e0.valid;
  assign e0_data = px_e0.data;
  assign px_e0.take = e0_take;
  assign e1_valid = px_e1.valid;
  assign e1_data = px_e1.data;
  assign px_e1.take = e1_take;
  assign e2_valid = px_e2.valid;
  assign e2_data = px_e2.data;
  assign px_e2.take = e2_take;
  assign ref_valid = px_ref.valid;
  assign ref_data = px_ref.data;
  assign px_ref.take = ref_take;

  // Output pixels and record
  assign out.valid = out_valid;
  assign out.pos.x = out_x;
  assign out.pos.y = out_y;
  assign out.pixel = out_pixel;
  assign stats.valid = stats_valid;
  assign stats.data = stats_data;
  assign stats.last = stats_last;
  assign stats_ready = stats.ready;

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

  // The IDs are constant on this port and only the checkers look at them
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ids;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ids = ^{m_axi_bid, m_axi_rid};
endmodule
