// Window and denoise unit harness

module sqb_hdr_window_tb
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [DIM_W-1:0] max_width,
    input logic cfg_start,
    input logic [DIM_W-1:0] cfg_width,
    input logic [DIM_W-1:0] cfg_height,
    input logic cfg_ref_enable,
    input logic [SIGMA_K_W-1:0] cfg_sigma_k,
    input logic [SIGMA_KNOTS*SIGMA_W-1:0] sigma_knots,
    input logic [SIGMA_KNOTS*INV_SIGMA_W-1:0] inv_sigma_knots,
    input logic [MOTION_KNOTS*ALPHA_W-1:0] motion_knots,
    input logic tone_valid,
    input logic [X_W-1:0] tone_x,
    input logic [Y_W-1:0] tone_y,
    input logic tone_flush,
    input logic [PIX_W-1:0] tone_current,
    input logic [PIX_W-1:0] tone_reference,
    output logic win_valid,
    output logic [X_W-1:0] win_x,
    output logic [Y_W-1:0] win_y,
    output logic [TAPS*PIX_W-1:0] win_current,
    output logic [TAPS*PIX_W-1:0] win_difference,
    output logic [PIX_W-1:0] win_reference,
    output logic out_valid,
    output logic [X_W-1:0] out_x,
    output logic [Y_W-1:0] out_y,
    output logic [PIX_W-1:0] out_pixel
);
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_tone_if tone ();
  sqb_hdr_win_if win ();
  sqb_hdr_out_if out ();

  assign max_width = DIM_W'(MAX_WIDTH);

  // Frame settings
  always_comb begin
    cfg.frame = '0;
    cfg.frame.width = cfg_width;
    cfg.frame.height = cfg_height;
    cfg.frame.ref_enable = cfg_ref_enable;
    cfg.frame.globals.sigma_k = cfg_sigma_k;
  end
  assign cfg.start = cfg_start;
  assign cfg.active = 1'b1;

  // Curves
  assign curve.weight = '0;
  assign curve.ghost = '0;
  assign curve.tone = '0;
  assign curve.sigma = sigma_knots;
  assign curve.inv_sigma = inv_sigma_knots;
  assign curve.motion = motion_knots;

  // Tone slots
  assign tone.valid = tone_valid;
  assign tone.pos.x = tone_x;
  assign tone.pos.y = tone_y;
  assign tone.pos.flush = tone_flush;
  assign tone.current = tone_current;
  assign tone.reference = tone_reference;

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

  // Observed outputs
  assign win_valid = win.valid;
  assign win_x = win.pos.x;
  assign win_y = win.pos.y;
  assign win_current = win.current;
  assign win_difference = win.difference;
  assign win_reference = win.reference;
  assign out_valid = out.valid;
  assign out_x = out.pos.x;
  assign out_y = out.pos.y;
  assign out_pixel = out.pixel;
endmodule
