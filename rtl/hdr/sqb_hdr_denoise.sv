// Motion-adaptive sigma filter and blend

module sqb_hdr_denoise
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_hdr_cfg_if.unit cfg,
    sqb_hdr_curve_if.denoise curve,
    sqb_hdr_win_if.denoise win,
    sqb_hdr_out_if.denoise out
);
  localparam int unsigned LATENCY = 14;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned GROUP_TAPS = TAPS / GROUPS;
  localparam int unsigned PART_W = PIX_W + 2;
  localparam int unsigned SUM_W = PIX_W + 4;
  localparam int unsigned DELTA_W = PIX_W + 1;
  localparam int unsigned TAP_COUNT_W = $clog2(TAPS + 1);
  localparam int unsigned TAP_STAGES = 6;

  // Wide products are split over the low and high byte of one factor
  localparam int unsigned PARTIAL_SHIFT = 8;

  // Sigma and inverse sigma curves, 33 knots over c
  localparam int unsigned SIGMA_F = 7;
  localparam int unsigned SIGMA_INDEX_W = PIX_W - SIGMA_F;
  localparam int unsigned INV_STEP_W = INV_SIGMA_W + 1;
  localparam int unsigned INV_PRODUCT_W = INV_STEP_W + SIGMA_F;
  localparam int unsigned FINE_F = 4;
  localparam int unsigned INV_FINE_W = INV_STEP_W + FINE_F;
  localparam int unsigned INV_COARSE_W = INV_STEP_W + SIGMA_F - FINE_F;
  localparam int unsigned INV_NUM_W = INV_PRODUCT_W + 1;
  localparam int unsigned SIGMA_STEP_W = SIGMA_W + 1;
  localparam int unsigned SIGMA_PRODUCT_W = SIGMA_STEP_W + SIGMA_F;
  localparam int unsigned SIGMA_NUM_W = SIGMA_W + SIGMA_F;
  localparam int unsigned THRESHOLD_W = SIGMA_K_W + SIGMA_NUM_W;
  localparam int unsigned DISTANCE_SHIFT = 15;

  // Motion metric and motion curve, 17 knots over n
  localparam int unsigned MOTION_PRODUCT_W = SUM_W + INV_SIGMA_W;
  localparam int unsigned MOTION_PART_W = SUM_W + PARTIAL_SHIFT;
  localparam int unsigned LEVEL_SHIFT = 8;
  localparam int unsigned MOTION_F = 8;
  localparam int unsigned MOTION_INDEX_W = PIX_W - MOTION_F;
  localparam int unsigned MOTION_STEP_W = ALPHA_W + 1;
  localparam int unsigned ALPHA_PRODUCT_W = MOTION_STEP_W + MOTION_F;
  localparam int unsigned ALPHA_NUM_W = ALPHA_PRODUCT_W + 1;

  // Sigma filter average and blend
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned RECIP_SHIFT = 15;
  localparam int unsigned FILTER_PRODUCT_W = SUM_W + RECIP_W;
  localparam int unsigned FILTER_PART_W = SUM_W + PARTIAL_SHIFT;
  localparam int unsigned FILTER_W = PIX_W + 1;
  localparam int unsigned BLEND_DELTA_W = FILTER_W + 1;
  localparam int unsigned BLEND_PRODUCT_W = ALPHA_W + BLEND_DELTA_W + 1;
  localparam int unsigned BLEND_SUM_W = BLEND_PRODUCT_W + 1;
  localparam int unsigned BLEND_SHIFT = 6;
  localparam int unsigned BLEND_OUT_W = BLEND_SUM_W - BLEND_SHIFT;

  typedef logic [RECIP_W-1:0] recip_t;

  // Reciprocals of the tap count in 1.15, padded to a power of two so that no count reads past
  // the table
  localparam recip_t RECIP[2**TAP_COUNT_W] = '{
      0: 16'd0,
      1: 16'd32768,
      2: 16'd16384,
      3: 16'd10923,
      4: 16'd8192,
      5: 16'd6554,
      6: 16'd5461,
      7: 16'd4681,
      8: 16'd4096,
      9: 16'd3641,
      default: 16'd0
  };

  logic [LATENCY-2:0] valid_pipe;
  out_pos_t pos_pipe[LATENCY-1];
  logic [PIX_W-1:0] reference_pipe[LATENCY-2];
  logic [TAPS-1:0][PIX_W-1:0] tap_pipe[TAP_STAGES];

  logic [PIX_W-1:0] centre;
  logic [SIGMA_INDEX_W-1:0] sigma_index;

  logic [INV_SIGMA_W-1:0] p1_inv_low;
  logic [INV_SIGMA_W-1:0] p1_inv_high;
  logic [SIGMA_W-1:0] p1_sigma_low;
  logic [SIGMA_W-1:0] p1_sigma_high;
  logic [SIGMA_F-1:0] p1_fraction;
  logic [GROUPS-1:0][PART_W-1:0] p1_motion_part;
  logic [TAPS-1:0][DELTA_W-1:0] p1_tap_delta;

  logic signed [INV_STEP_W-1:0] p2_inv_step;
  logic [INV_SIGMA_W-1:0] p2_inv_low;
  logic signed [SIGMA_STEP_W-1:0] p2_sigma_step;
  logic [SIGMA_W-1:0] p2_sigma_low;
  logic [SIGMA_F-1:0] p2_fraction;
  logic [SUM_W-1:0] p2_motion;
  logic [TAPS-1:0][PIX_W-1:0] p2_distance;

  logic signed [INV_FINE_W-1:0] p3_inv_fine_product;
  logic signed [INV_COARSE_W-1:0] p3_inv_coarse_product;
  logic [INV_SIGMA_W-1:0] p3_inv_low;
  logic signed [SIGMA_PRODUCT_W-1:0] p3_sigma_product;
  logic [SIGMA_W-1:0] p3_sigma_low;
  logic [SUM_W-1:0] p3_motion;
  logic [TAPS-1:0][PIX_W-1:0] p3_distance;

  logic signed [INV_NUM_W-1:0] inv_num;
  logic signed [SIGMA_PRODUCT_W:0] sigma_num;
  logic [INV_SIGMA_W-1:0] p4_inv_sigma;
  logic [SIGMA_NUM_W-1:0] p4_sigma_num;
  logic [SUM_W-1:0] p4_motion;
  logic [TAPS-1:0][PIX_W-1:0] p4_distance;

  logic [SIGMA_K_W-1:0] sigma_k;
  logic [MOTION_PART_W-1:0] p5_motion_low;
  logic [MOTION_PART_W-1:0] p5_motion_high;
  logic [THRESHOLD_W-1:0] p5_threshold;
  logic [TAPS-1:0][PIX_W-1:0] p5_distance;

  logic [MOTION_PRODUCT_W-1:0] p6_motion_product;
  logic [TAPS-1:0] p6_include;

  logic [PIX_W-1:0] p7_level;
  logic [TAP_COUNT_W-1:0] p7_count;
  logic [GROUPS-1:0][PART_W-1:0] p7_filter_part;
  logic [TAP_COUNT_W-1:0] include_count;
  logic [GROUPS-1:0][PART_W-1:0] filter_part;

  logic [MOTION_INDEX_W-1:0] motion_index;
  logic [ALPHA_W-1:0] p8_motion_low;
  logic [ALPHA_W-1:0] p8_motion_high;
  logic [MOTION_F-1:0] p8_motion_fraction;
  logic [SUM_W-1:0] p8_filter_sum;
  recip_t p8_recip;

  logic signed [MOTION_STEP_W-1:0] p9_motion_step;
  logic [ALPHA_W-1:0] p9_motion_low;
  logic [MOTION_F-1:0] p9_motion_fraction;
  logic [FILTER_PART_W-1:0] p9_filter_low;
  logic [FILTER_PART_W-1:0] p9_filter_high;

  logic signed [ALPHA_PRODUCT_W-1:0] p10_alpha_product;
  logic [ALPHA_W-1:0] p10_motion_low;
  logic [FILTER_PRODUCT_W-1:0] filter_rounded;
  logic [FILTER_W-1:0] p10_filtered;

  logic signed [ALPHA_NUM_W-1:0] alpha_num;
  logic signed [BLEND_DELTA_W-1:0] p11_blend_delta;
  logic [ALPHA_W-1:0] p11_alpha;

  logic signed [BLEND_PRODUCT_W-1:0] p12_blend_product;

  logic signed [BLEND_SUM_W-1:0] p13_blend_sum;
  logic signed [BLEND_OUT_W-1:0] blend_out;

  // Carry valid, position and reference
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-3:0], win.valid};
    end
  end

  always_ff @(posedge clk) begin
    pos_pipe[0] <= win.pos;
    reference_pipe[0] <= win.reference;
    for (int s = 1; s < LATENCY - 1; s++) begin
      pos_pipe[s] <= pos_pipe[s-1];
    end
    for (int s = 1; s < LATENCY - 2; s++) begin
      reference_pipe[s] <= reference_pipe[s-1];
    end
  end

  // Stage 1: look up sigma knots, sum tap groups, take tap deltas
  assign centre = win.current[CENTRE_TAP];
  assign sigma_index = centre[PIX_W-1:SIGMA_F];

  always_ff @(posedge clk) begin
    p1_inv_low <= curve.inv_sigma[sigma_index];
    p1_inv_high <= curve.inv_sigma[(SIGMA_INDEX_W+1)'(sigma_index)+1];
    p1_sigma_low <= curve.sigma[sigma_index];
    p1_sigma_high <= curve.sigma[(SIGMA_INDEX_W+1)'(sigma_index)+1];
    p1_fraction <= centre[SIGMA_F-1:0];
    for (int g = 0; g < GROUPS; g++) begin
      p1_motion_part[g] <= PART_W'(win.difference[GROUP_TAPS*g]) +
          PART_W'(win.difference[GROUP_TAPS*g+1]) + PART_W'(win.difference[GROUP_TAPS*g+2]);
    end
    for (int j = 0; j < TAPS; j++) begin
      p1_tap_delta[j] <= DELTA_W'(win.current[j]) - DELTA_W'(centre);
    end
  end

  // Carry the taps to the filter sum
  always_ff @(posedge clk) begin
    tap_pipe[0] <= win.current;
    for (int s = 1; s < TAP_STAGES; s++) begin
      tap_pipe[s] <= tap_pipe[s-1];
    end
  end

  // Stage 2: knot steps, motion sum, tap distances
  always_ff @(posedge clk) begin
    p2_inv_step <= $signed({1'b0, p1_inv_high}) - $signed({1'b0, p1_inv_low});
    p2_inv_low <= p1_inv_low;
    p2_sigma_step <= $signed({1'b0, p1_sigma_high}) - $signed({1'b0, p1_sigma_low});
    p2_sigma_low <= p1_sigma_low;
    p2_fraction <= p1_fraction;
    p2_motion <= SUM_W'(p1_motion_part[0]) + SUM_W'(p1_motion_part[1]) + SUM_W'(p1_motion_part[2]);
    for (int j = 0; j < TAPS; j++) begin
      p2_distance[j] <= p1_tap_delta[j][DELTA_W-1] ? PIX_W'(-p1_tap_delta[j]) :
          PIX_W'(p1_tap_delta[j]);
    end
  end

  // Stage 3: interpolation products
  always_ff @(posedge clk) begin
    p3_inv_fine_product <= p2_inv_step * $signed({1'b0, p2_fraction[FINE_F-1:0]});
    p3_inv_coarse_product <= p2_inv_step * $signed({1'b0, p2_fraction[SIGMA_F-1:FINE_F]});
    p3_inv_low <= p2_inv_low;
    p3_sigma_product <= p2_sigma_step * $signed({1'b0, p2_fraction});
    p3_sigma_low <= p2_sigma_low;
    p3_motion <= p2_motion;
    p3_distance <= p2_distance;
  end

  // Stage 4: inverse sigma, rounded, and the unrounded sigma numerator
  assign inv_num = $signed(
      {2'b0, p3_inv_low, SIGMA_F'(1 << (SIGMA_F - 1))}
  ) + INV_NUM_W'(p3_inv_fine_product) + (INV_NUM_W'(p3_inv_coarse_product) <<< FINE_F);
  assign sigma_num = $signed({2'b0, p3_sigma_low, SIGMA_F'(0)}) + p3_sigma_product;

  always_ff @(posedge clk) begin
    p4_inv_sigma <= inv_num[SIGMA_F+:INV_SIGMA_W];
    p4_sigma_num <= sigma_num[SIGMA_NUM_W-1:0];
    p4_motion <= p3_motion;
    p4_distance <= p3_distance;
  end

  // Register K, so that the threshold product starts at a local register. K holds still for
  // the frame, and the first pixel reaches stage 5 long after cfg.start.
  always_ff @(posedge clk) begin
    sigma_k <= cfg.frame.globals.sigma_k;
  end

  // Stage 5: partial products of the motion metric, sigma threshold product
  always_ff @(posedge clk) begin
    p5_motion_low <= p4_motion * p4_inv_sigma[PARTIAL_SHIFT-1:0];
    p5_motion_high <= p4_motion * p4_inv_sigma[INV_SIGMA_W-1:PARTIAL_SHIFT];
    p5_threshold <= sigma_k * p4_sigma_num;
    p5_distance <= p4_distance;
  end

  // Stage 6: sum the motion partial products, compare every tap with the threshold
  always_ff @(posedge clk) begin
    p6_motion_product <= MOTION_PRODUCT_W'(p5_motion_low) + {p5_motion_high, PARTIAL_SHIFT'(0)};
    for (int j = 0; j < TAPS; j++) begin
      p6_include[j] <= j == CENTRE_TAP ||
          {p5_distance[j], DISTANCE_SHIFT'(0)} <= THRESHOLD_W'(p5_threshold);
    end
  end

  // Stage 7: saturate n, count and sum the included taps
  always_comb begin
    include_count = '0;
    for (int j = 0; j < TAPS; j++) begin
      include_count = include_count + TAP_COUNT_W'(p6_include[j]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      filter_part[g] = '0;
      for (int k = 0; k < GROUP_TAPS; k++) begin
        if (p6_include[GROUP_TAPS*g+k]) begin
          filter_part[g] = filter_part[g] + PART_W'(tap_pipe[TAP_STAGES-1][GROUP_TAPS*g+k]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|p6_motion_product[MOTION_PRODUCT_W-1:LEVEL_SHIFT+PIX_W]) begin
      p7_level <= PIX_W'(PIX_MAX);
    end else begin
      p7_level <= p6_motion_product[LEVEL_SHIFT+:PIX_W];
    end
    p7_count <= include_count;
    p7_filter_part <= filter_part;
  end

  // Stage 8: look up motion knots, filter sum and its reciprocal
  assign motion_index = p7_level[PIX_W-1:MOTION_F];

  always_ff @(posedge clk) begin
    p8_motion_low <= curve.motion[motion_index];
    p8_motion_high <= curve.motion[(MOTION_INDEX_W+1)'(motion_index)+1];
    p8_motion_fraction <= p7_level[MOTION_F-1:0];
    p8_filter_sum <= SUM_W'(p7_filter_part[0]) + SUM_W'(p7_filter_part[1]) +
        SUM_W'(p7_filter_part[2]);
    p8_recip <= RECIP[p7_count];
  end

  // Stage 9: motion knot step, partial products of the average
  always_ff @(posedge clk) begin
    p9_motion_step <= $signed({1'b0, p8_motion_high}) - $signed({1'b0, p8_motion_low});
    p9_motion_low <= p8_motion_low;
    p9_motion_fraction <= p8_motion_fraction;
    p9_filter_low <= p8_filter_sum * p8_recip[PARTIAL_SHIFT-1:0];
    p9_filter_high <= p8_filter_sum * p8_recip[RECIP_W-1:PARTIAL_SHIFT];
  end

  // Stage 10: alpha interpolation product, filtered value rounded
  // The rounding constant overlaps both partial products, so it enters their sum as a third
  // operand. It costs one row of carry-save adders ahead of the carry chain.
  assign filter_rounded = FILTER_PRODUCT_W'(p9_filter_low) + {p9_filter_high, PARTIAL_SHIFT'(0)} +
      FILTER_PRODUCT_W'(1 << (RECIP_SHIFT - 1));

  always_ff @(posedge clk) begin
    p10_alpha_product <= p9_motion_step * $signed({1'b0, p9_motion_fraction});
    p10_motion_low <= p9_motion_low;
    p10_filtered <= filter_rounded[RECIP_SHIFT+:FILTER_W];
  end

  // Stage 11: alpha rounded, distance from the reference
  assign alpha_num = $signed(
      {2'b0, p10_motion_low, MOTION_F'(1 << (MOTION_F - 1))}
  ) + p10_alpha_product;

  always_ff @(posedge clk) begin
    if (cfg.frame.ref_enable) begin
      p11_alpha <= alpha_num[MOTION_F+:ALPHA_W];
    end else begin
      p11_alpha <= ALPHA_W'(ALPHA_ONE);
    end
    p11_blend_delta <= $signed({1'b0, p10_filtered}) - $signed(BLEND_DELTA_W'(reference_pipe[9]));
  end

  // Stage 12: blend product
  always_ff @(posedge clk) begin
    p12_blend_product <= $signed({1'b0, p11_alpha}) * p11_blend_delta;
  end

  // Stage 13: add the reference with the rounding constant below it
  always_ff @(posedge clk) begin
    p13_blend_sum <= $signed({
      {(BLEND_SUM_W - PIX_W - BLEND_SHIFT) {1'b0}},
      reference_pipe[11],
      BLEND_SHIFT'(1 << (BLEND_SHIFT - 1))
    }) + p12_blend_product;
  end

  // Stage 14: clamp to the pixel range
  assign blend_out = p13_blend_sum[BLEND_SUM_W-1:BLEND_SHIFT];

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      out.valid <= 1'b0;
    end else begin
      out.valid <= valid_pipe[LATENCY-2];
    end
  end

  always_ff @(posedge clk) begin
    out.pos <= pos_pipe[LATENCY-2];
    if (blend_out < 0) begin
      out.pixel <= '0;
    end else if (blend_out > BLEND_OUT_W'(PIX_MAX)) begin
      out.pixel <= PIX_W'(PIX_MAX);
    end else begin
      out.pixel <= PIX_W'(blend_out);
    end
  end
endmodule
