// Curves of the running frame's bank

interface sqb_hdr_curve_if;
  import sqb_hdr_pkg::*;

  logic [MERGE_KNOTS-1:0][WEIGHT_W-1:0] weight;
  logic [MERGE_KNOTS-1:0][GHOST_W-1:0] ghost;
  logic [TONE_KNOTS-1:0][TONE_W-1:0] tone;
  logic [SIGMA_KNOTS-1:0][SIGMA_W-1:0] sigma;
  logic [SIGMA_KNOTS-1:0][INV_SIGMA_W-1:0] inv_sigma;
  logic [MOTION_KNOTS-1:0][ALPHA_W-1:0] motion;

  modport curves(
      output weight,
      output ghost,
      output tone,
      output sigma,
      output inv_sigma,
      output motion
  );
  modport merge(input weight, input ghost);
  modport tone_map(input tone);
  modport denoise(input sigma, input inv_sigma, input motion);
endinterface
