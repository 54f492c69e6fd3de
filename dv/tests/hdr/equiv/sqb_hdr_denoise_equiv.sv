// Denoise filter with flat ports

module sqb_hdr_denoise_equiv
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input logic   start,
    input logic   active,
    input frame_t frame,

    // Curves
    input logic [SIGMA_KNOTS-1:0][SIGMA_W-1:0] sigma,
    input logic [SIGMA_KNOTS-1:0][INV_SIGMA_W-1:0] inv_sigma,
    input logic [MOTION_KNOTS-1:0][ALPHA_W-1:0] motion,

    // Window
    input logic win_valid,
    input out_pos_t win_pos,
    input logic [TAPS-1:0][PIX_W-1:0] win_current,
    input logic [TAPS-1:0][PIX_W-1:0] win_difference,
    input logic [PIX_W-1:0] win_reference,

    // Output pixel
    output logic out_valid,
    output out_pos_t out_pos,
    output logic [PIX_W-1:0] out_pixel
);
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_win_if win ();
  sqb_hdr_out_if out ();

  assign cfg.start = start;
  assign cfg.active = active;
  assign cfg.frame = frame;
  assign curve.weight = '0;
  assign curve.ghost = '0;
  assign curve.tone = '0;
  assign curve.sigma = sigma;
  assign curve.inv_sigma = inv_sigma;
  assign curve.motion = motion;
  assign win.valid = win_valid;
  assign win.pos = win_pos;
  assign win.current = win_current;
  assign win.difference = win_difference;
  assign win.reference = win_reference;
  assign out_valid = out.valid;
  assign out_pos = out.pos;
  assign out_pixel = out.pixel;

  sqb_hdr_denoise u_denoise (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .curve(curve),
      .win  (win),
      .out  (out)
  );
endmodule
