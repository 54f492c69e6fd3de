// HDR host port unit harness

module sqb_hdr_host_tb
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

    // Queue head
    output logic queue_valid,
    input logic queue_ready,
    output logic [DIM_W-1:0] queue_width,
    output logic [DIM_W-1:0] queue_height,
    output logic [1:0] queue_cfa,
    output logic [1:0] queue_exposures,
    output logic queue_ref_enable,
    output logic queue_bank,
    output logic [15:0] queue_frame_id,
    output logic [FRAME_STREAMS*AXI_AW-1:0] queue_base,
    output logic [FRAME_STREAMS*AXI_AW-1:0] queue_stride,
    output logic [AXI_AW-1:0] queue_stats_base,
    output logic [2*RATIO_W-1:0] queue_ratio,
    output logic [4*PIX_W-1:0] queue_black,
    output logic [PIX_W-1:0] queue_sat_level,
    output logic [PIX_W-1:0] queue_dark_level,
    output logic [SIGMA_K_W-1:0] queue_sigma_k,

    // Frame control
    output logic ctl_enable,
    output logic ctl_abort,
    output logic ctl_resume,
    input logic ctl_busy,
    input logic ctl_halted,
    input logic ctl_aborting,
    input logic ctl_run_valid,
    input logic ctl_run_bank,
    input logic ctl_done,
    input logic [15:0] ctl_done_id,
    input logic ctl_error,
    input logic [2:0] ctl_error_stream,
    input logic [1:0] ctl_error_resp,
    input logic [15:0] ctl_error_id,
    input logic ctl_abort_done,
    input logic [COUNT_W-1:0] ctl_perf_cycles,
    input logic [READ_STREAMS*COUNT_W-1:0] ctl_perf_wait_stream,
    input logic [COUNT_W-1:0] ctl_perf_wait_out,

    // Running frame's bank and its curves
    input logic cfg_bank,
    output logic [MERGE_KNOTS*WEIGHT_W-1:0] curve_weight,
    output logic [MERGE_KNOTS*GHOST_W-1:0] curve_ghost,
    output logic [TONE_KNOTS*TONE_W-1:0] curve_tone,
    output logic [SIGMA_KNOTS*SIGMA_W-1:0] curve_sigma,
    output logic [SIGMA_KNOTS*INV_SIGMA_W-1:0] curve_inv_sigma,
    output logic [MOTION_KNOTS*ALPHA_W-1:0] curve_motion
);
  sqb_hdr_queue_if queue ();
  sqb_hdr_ctl_if ctl ();
  sqb_hdr_table_if table_bus ();
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();

  frame_t cfg_frame;

  // Queue head
  assign queue_valid = queue.valid;
  assign queue.ready = queue_ready;
  assign queue_width = queue.frame.width;
  assign queue_height = queue.frame.height;
  assign queue_cfa = queue.frame.cfa;
  assign queue_exposures = queue.frame.exposures;
  assign queue_ref_enable = queue.frame.ref_enable;
  assign queue_bank = queue.frame.bank;
  assign queue_frame_id = queue.frame.frame_id;
  assign queue_base = queue.frame.base;
  assign queue_stride = queue.frame.stride;
  assign queue_stats_base = queue.frame.stats_base;
  assign queue_ratio = queue.frame.ratio;
  assign queue_black = queue.frame.globals.black;
  assign queue_sat_level = queue.frame.globals.sat_level;
  assign queue_dark_level = queue.frame.globals.dark_level;
  assign queue_sigma_k = queue.frame.globals.sigma_k;

  // Frame control
  assign ctl_enable = ctl.enable;
  assign ctl_abort = ctl.abort;
  assign ctl_resume = ctl.resume;
  assign ctl.busy = ctl_busy;
  assign ctl.halted = ctl_halted;
  assign ctl.aborting = ctl_aborting;
  assign ctl.run_valid = ctl_run_valid;
  assign ctl.run_bank = ctl_run_bank;
  assign ctl.done = ctl_done;
  assign ctl.done_id = ctl_done_id;
  assign ctl.error = ctl_error;
  assign ctl.error_stream = stream_e'(ctl_error_stream);
  assign ctl.error_resp = ctl_error_resp;
  assign ctl.error_id = ctl_error_id;
  assign ctl.abort_done = ctl_abort_done;
  assign ctl.perf_cycles = ctl_perf_cycles;
  assign ctl.perf_wait_stream = ctl_perf_wait_stream;
  assign ctl.perf_wait_out = ctl_perf_wait_out;

  // Running frame, of which the curves read only the bank
  always_comb begin
    cfg_frame = '0;
    cfg_frame.bank = cfg_bank;
  end

  assign cfg.frame = cfg_frame;
  assign cfg.start = 1'b0;
  assign cfg.active = 1'b0;

  // Curves
  assign curve_weight = curve.weight;
  assign curve_ghost = curve.ghost;
  assign curve_tone = curve.tone;
  assign curve_sigma = curve.sigma;
  assign curve_inv_sigma = curve.inv_sigma;
  assign curve_motion = curve.motion;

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
endmodule
