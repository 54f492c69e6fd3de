// HDR window gather with flat ports

module sqb_hdr_window_flat
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Running frame
    input frame_t cfg_frame,
    input logic   cfg_start,
    input logic   cfg_active,

    // Tone-mapped pixels
    input logic tone_valid,
    input pos_t tone_pos,
    input logic [PIX_W-1:0] tone_current,
    input logic [PIX_W-1:0] tone_reference,

    // Windows into the denoise
    output logic win_valid,
    output out_pos_t win_pos,
    output logic [TAPS-1:0][PIX_W-1:0] win_current,
    output logic [TAPS-1:0][PIX_W-1:0] win_difference,
    output logic [PIX_W-1:0] win_reference
);

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_tone_if tone ();
  sqb_hdr_win_if win ();

  // Drive the unit inputs
  assign cfg.frame = cfg_frame;
  assign cfg.start = cfg_start;
  assign cfg.active = cfg_active;
  assign tone.valid = tone_valid;
  assign tone.pos = tone_pos;
  assign tone.current = tone_current;
  assign tone.reference = tone_reference;

  sqb_hdr_window u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .tone (tone.window),
      .win  (win.window)
  );

  // Return the unit outputs
  assign win_valid = win.valid;
  assign win_pos = win.pos;
  assign win_current = win.current;
  assign win_difference = win.difference;
  assign win_reference = win.reference;
endmodule
