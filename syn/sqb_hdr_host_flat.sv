// HDR host port and frame control with flat ports

module sqb_hdr_host_flat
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
    output logic irq,

    // Running frame
    output frame_t cfg_frame,
    output logic   cfg_start,
    output logic   cfg_active,

    // Curves of the running frame
    output logic [MERGE_KNOTS-1:0][WEIGHT_W-1:0] curve_weight,
    output logic [MERGE_KNOTS-1:0][GHOST_W-1:0] curve_ghost,
    output logic [TONE_KNOTS-1:0][TONE_W-1:0] curve_tone,
    output logic [SIGMA_KNOTS-1:0][SIGMA_W-1:0] curve_sigma,
    output logic [SIGMA_KNOTS-1:0][INV_SIGMA_W-1:0] curve_inv_sigma,
    output logic [MOTION_KNOTS-1:0][ALPHA_W-1:0] curve_motion,

    // Read streams
    input logic px_e0_valid,
    input logic [PIX_W-1:0] px_e0_data,
    output logic px_e0_take,
    input logic px_e1_valid,
    input logic [PIX_W-1:0] px_e1_data,
    output logic px_e1_take,
    input logic px_e2_valid,
    input logic [PIX_W-1:0] px_e2_data,
    output logic px_e2_take,
    input logic px_ref_valid,
    input logic [PIX_W-1:0] px_ref_data,
    output logic px_ref_take,

    // Slots into the merge
    output logic slot_valid,
    output pos_t slot_pos,
    output logic [READ_STREAMS-1:0][PIX_W-1:0] slot_sample,

    // Read DMA control
    output logic rd_start,
    output logic rd_stop,
    input logic rd_idle,
    input logic rd_error,
    input stream_e rd_error_stream,
    input logic [1:0] rd_error_resp,

    // Write DMA control
    output logic wr_start,
    output logic wr_stop,
    input logic wr_credit,
    input logic wr_done,
    input logic wr_idle,
    input logic wr_error,
    input stream_e wr_error_stream,
    input logic [1:0] wr_error_resp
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
  sqb_hdr_rd_if rd ();
  sqb_hdr_wr_if wr ();

  // Drive the unit inputs
  assign px_e0.valid = px_e0_valid;
  assign px_e0.data = px_e0_data;
  assign px_e1.valid = px_e1_valid;
  assign px_e1.data = px_e1_data;
  assign px_e2.valid = px_e2_valid;
  assign px_e2.data = px_e2_data;
  assign px_ref.valid = px_ref_valid;
  assign px_ref.data = px_ref_data;
  assign rd.idle = rd_idle;
  assign rd.error = rd_error;
  assign rd.error_stream = rd_error_stream;
  assign rd.error_resp = rd_error_resp;
  assign wr.credit = wr_credit;
  assign wr.done = wr_done;
  assign wr.idle = wr_idle;
  assign wr.error = wr_error;
  assign wr.error_stream = wr_error_stream;
  assign wr.error_resp = wr_error_resp;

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
      .queue         (queue.regs),
      .ctl           (ctl.regs),
      .table_bus     (table_bus.regs),
      .irq           (irq)
  );

  sqb_hdr_curves u_curves (
      .clk      (clk),
      .rst_n    (rst_n),
      .table_bus(table_bus.curves),
      .cfg      (cfg.unit),
      .curve    (curve.curves)
  );

  sqb_hdr_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .queue (queue.ctrl),
      .ctl   (ctl.ctrl),
      .cfg   (cfg.ctrl),
      .px_e0 (px_e0.ctrl),
      .px_e1 (px_e1.ctrl),
      .px_e2 (px_e2.ctrl),
      .px_ref(px_ref.ctrl),
      .slot  (slot.ctrl),
      .rd    (rd.ctrl),
      .wr    (wr.ctrl)
  );

  // Return the unit outputs
  assign cfg_frame = cfg.frame;
  assign cfg_start = cfg.start;
  assign cfg_active = cfg.active;
  assign curve_weight = curve.weight;
  assign curve_ghost = curve.ghost;
  assign curve_tone = curve.tone;
  assign curve_sigma = curve.sigma;
  assign curve_inv_sigma = curve.inv_sigma;
  assign curve_motion = curve.motion;
  assign px_e0_take = px_e0.take;
  assign px_e1_take = px_e1.take;
  assign px_e2_take = px_e2.take;
  assign px_ref_take = px_ref.take;
  assign slot_valid = slot.valid;
  assign slot_pos = slot.pos;
  assign slot_sample = slot.sample;
  assign rd_start = rd.start;
  assign rd_stop = rd.stop;
  assign wr_start = wr.start;
  assign wr_stop = wr.stop;
endmodule
