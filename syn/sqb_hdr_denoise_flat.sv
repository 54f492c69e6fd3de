// HDR denoise with flat ports

module sqb_hdr_denoise_flat
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Running frame
    input frame_t cfg_frame,
    input logic   cfg_start,
    input logic   cfg_active,

    // Curves of the running frame
    input logic [SIGMA_KNOTS-1:0][SIGMA_W-1:0] curve_sigma,
    input logic [SIGMA_KNOTS-1:0][INV_SIGMA_W-1:0] curve_inv_sigma,
    input logic [MOTION_KNOTS-1:0][ALPHA_W-1:0] curve_motion,

    // Windows from the gather
    input logic win_valid,
    input out_pos_t win_pos,
    input logic [TAPS-1:0][PIX_W-1:0] win_current,
    input logic [TAPS-1:0][PIX_W-1:0] win_difference,
    input logic [PIX_W-1:0] win_reference,

    // Output pixels
    output logic out_valid,
    output out_pos_t out_pos,
    output logic [PIX_W-1:0] out_pixel
);

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_win_if win ();
  sqb_hdr_out_if out ();

  // Drive the unit inputs
  assign cfg.frame = cfg_frame;
  assign cfg.start = cfg_start;
  assign cfg.active = cfg_active;
  assign curve.sigma = curve_sigma;
  assign curve.inv_sigma = curve_inv_sigma;
  assign curve.motion = curve_motion;
  assign win.valid = win_valid;
  assign win.pos = win_pos;
  assign win.current = win_current;
  assign win.difference = win_difference;
  assign win.reference = win_reference;

  sqb_hdr_denoise u_denoise (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .curve(curve.denoise),
      .win  (win.denoise),
      .out  (out.denoise)
  );

  // Return the unit outputs
  assign out_valid = out.valid;
  assign out_pos   = out.pos;
  assign out_pixel = out.pixel;
endmodule
