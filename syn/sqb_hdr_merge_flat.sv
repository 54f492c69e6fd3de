// HDR merge and tone curve with flat ports

module sqb_hdr_merge_flat
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Running frame
    input frame_t cfg_frame,
    input logic   cfg_start,
    input logic   cfg_active,

    // Curves of the running frame
    input logic [MERGE_KNOTS-1:0][WEIGHT_W-1:0] curve_weight,
    input logic [MERGE_KNOTS-1:0][ GHOST_W-1:0] curve_ghost,
    input logic [ TONE_KNOTS-1:0][  TONE_W-1:0] curve_tone,

    // Slots from frame control
    input logic slot_valid,
    input pos_t slot_pos,
    input logic [READ_STREAMS-1:0][PIX_W-1:0] slot_sample,

    // Pixel counts into the statistics
    output logic count_valid,
    output logic count_saturated,
    output logic count_dark,

    // Tone-mapped pixels into the window
    output logic tone_valid,
    output pos_t tone_pos,
    output logic [PIX_W-1:0] tone_current,
    output logic [PIX_W-1:0] tone_reference
);

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_slot_if slot ();
  sqb_hdr_lin_if lin ();
  sqb_hdr_count_if count ();
  sqb_hdr_tone_if tone ();

  // Drive the unit inputs
  assign cfg.frame = cfg_frame;
  assign cfg.start = cfg_start;
  assign cfg.active = cfg_active;
  assign curve.weight = curve_weight;
  assign curve.ghost = curve_ghost;
  assign curve.tone = curve_tone;
  assign slot.valid = slot_valid;
  assign slot.pos = slot_pos;
  assign slot.sample = slot_sample;

  sqb_hdr_merge u_merge (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.unit),
      .curve(curve.merge),
      .slot (slot.merge),
      .lin  (lin.merge),
      .count(count.merge)
  );

  sqb_hdr_tone u_tone (
      .clk  (clk),
      .rst_n(rst_n),
      .curve(curve.tone_map),
      .lin  (lin.tone),
      .tone (tone.tone)
  );

  // Return the unit outputs
  assign count_valid = count.valid;
  assign count_saturated = count.saturated;
  assign count_dark = count.dark;
  assign tone_valid = tone.valid;
  assign tone_pos = tone.pos;
  assign tone_current = tone.current;
  assign tone_reference = tone.reference;
endmodule
