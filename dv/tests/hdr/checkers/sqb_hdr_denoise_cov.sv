// Denoise cover points

module sqb_hdr_denoise_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reference,
    input logic compare_valid,
    input logic [TAPS-1:0][PIX_W-1:0] distance,
    input logic [SIGMA_K_W+PIX_W+6:0] threshold,
    input logic include_valid,
    input logic [$clog2(TAPS + 1)-1:0] include_count,
    input logic motion_clamped,
    input logic alpha_valid,
    input logic [ALPHA_W-1:0] alpha,
    input logic blend_valid,
    input logic blend_low,
    input logic blend_high
);
  localparam int unsigned DISTANCE_SHIFT = 15;

  logic [TAPS-1:0] at_threshold;

  // Flag the outer taps whose scaled distance equals the unrounded threshold
  always_comb begin
    for (int j = 0; j < TAPS; j++) begin
      at_threshold[j] = (j != CENTRE_TAP) &&
          ({distance[j], DISTANCE_SHIFT'(0)} == ($bits(distance[j]) + DISTANCE_SHIFT)'(threshold));
    end
  end

  // A tap exactly at the threshold is included
  c_sigma_at_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) compare_valid && at_threshold != '0);

  // Sigma filter extremes
  c_sigma_all_taps :
  cover property (@(posedge clk) disable iff (!rst_n) include_valid && include_count == TAPS);
  c_sigma_centre_only :
  cover property (@(posedge clk) disable iff (!rst_n) include_valid && include_count == 1);

  // Motion metric clamped, and the blend at its ends
  c_motion_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) include_valid && reference && motion_clamped);
  c_alpha_zero :
  cover property (@(posedge clk) disable iff (!rst_n) alpha_valid && reference && alpha == '0);
  c_alpha_one :
  cover property (@(posedge clk) disable iff (!rst_n)
      alpha_valid && reference && alpha == ALPHA_W'(ALPHA_ONE));

  // Output clamp on a valid pixel
  c_blend_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) blend_valid && blend_low);
  c_blend_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) blend_valid && blend_high);
endmodule
