// Merge and tone harness

module sqb_hdr_merge_tb
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] cfa,
    input logic [1:0] exposures,
    input logic [RATIO_W-1:0] e1_ratio,
    input logic [RATIO_W-1:0] e2_ratio,
    input logic [4*PIX_W-1:0] black,
    input logic [PIX_W-1:0] sat_level,
    input logic [PIX_W-1:0] dark_level,
    input logic [MERGE_KNOTS*WEIGHT_W-1:0] weight_knots,
    input logic [MERGE_KNOTS*GHOST_W-1:0] ghost_knots,
    input logic [TONE_KNOTS*TONE_W-1:0] tone_knots,
    input logic slot_valid,
    input logic [X_W-1:0] slot_x,
    input logic [Y_W-1:0] slot_y,
    input logic slot_flush,
    input logic [READ_STREAMS*PIX_W-1:0] slot_sample,
    input logic direct,
    input logic direct_valid,
    input logic [LIN_W-1:0] direct_linear,
    output logic lin_valid,
    output logic [X_W-1:0] lin_x,
    output logic [Y_W-1:0] lin_y,
    output logic lin_flush,
    output logic [LIN_W-1:0] lin_linear,
    output logic [PIX_W-1:0] lin_reference,
    output logic count_valid,
    output logic count_saturated,
    output logic count_dark,
    output logic tone_valid,
    output logic [X_W-1:0] tone_x,
    output logic [Y_W-1:0] tone_y,
    output logic tone_flush,
    output logic [PIX_W-1:0] tone_current,
    output logic [PIX_W-1:0] tone_reference
);
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_slot_if slot ();
  sqb_hdr_lin_if lin ();
  sqb_hdr_lin_if tone_in ();
  sqb_hdr_count_if count ();
  sqb_hdr_tone_if tone ();

  // Drive the frame settings
  always_comb begin
    cfg.frame = '0;
    cfg.frame.cfa = cfa_e'(cfa);
    cfg.frame.exposures = exposures;
    cfg.frame.ratio[0] = e1_ratio;
    cfg.frame.ratio[1] = e2_ratio;
    cfg.frame.globals.black = black;
    cfg.frame.globals.sat_level = sat_level;
    cfg.frame.globals.dark_level = dark_level;
  end
  assign cfg.start = 1'b0;
  assign cfg.active = 1'b1;

  // Drive the curves
  assign curve.weight = weight_knots;
  assign curve.ghost = ghost_knots;
  assign curve.tone = tone_knots;
  assign curve.sigma = '0;
  assign curve.inv_sigma = '0;
  assign curve.motion = '0;

  // Drive the slot
  assign slot.valid = slot_valid;
  assign slot.pos.x = slot_x;
  assign slot.pos.y = slot_y;
  assign slot.pos.flush = slot_flush;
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

  // Feed tone from the merge or straight from the harness
  assign tone_in.valid = direct ? direct_valid : lin.valid;
  assign tone_in.pos = direct ? slot.pos : lin.pos;
  assign tone_in.linear = direct ? direct_linear : lin.linear;
  assign tone_in.reference = direct ? slot.sample[STREAM_REF] : lin.reference;

  sqb_hdr_tone u_tone (
      .clk  (clk),
      .rst_n(rst_n),
      .curve(curve.tone_map),
      .lin  (tone_in.tone),
      .tone (tone.tone)
  );

  // Flatten the outputs
  assign lin_valid = lin.valid;
  assign lin_x = lin.pos.x;
  assign lin_y = lin.pos.y;
  assign lin_flush = lin.pos.flush;
  assign lin_linear = lin.linear;
  assign lin_reference = lin.reference;
  assign count_valid = count.valid;
  assign count_saturated = count.saturated;
  assign count_dark = count.dark;
  assign tone_valid = tone.valid;
  assign tone_x = tone.pos.x;
  assign tone_y = tone.pos.y;
  assign tone_flush = tone.pos.flush;
  assign tone_current = tone.current;
  assign tone_reference = tone.reference;
endmodule
