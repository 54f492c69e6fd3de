// Exposure merge stage

module sqb_hdr_merge_stage
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [RATIO_W-1:0] shorter_ratio,
    input logic [RATIO_W-1:0] longer_ratio,
    input logic [MERGE_KNOTS-1:0][WEIGHT_W-1:0] weight_knots,
    input logic [MERGE_KNOTS-1:0][GHOST_W-1:0] ghost_knots,
    input logic in_valid,
    input logic [LIN_W-1:0] longer,
    input logic [PIX_W-1:0] longer_sample,
    input logic longer_saturated,
    input logic [PIX_W-1:0] shorter_sample,
    output logic out_valid,
    output logic [LIN_W-1:0] merged
);
  localparam int unsigned LATENCY = 8;
  localparam int unsigned CURVE_INDEX_W = $clog2(MERGE_KNOTS);
  localparam int unsigned CURVE_FRAC_W = PIX_W - $clog2(MERGE_KNOTS - 1);
  localparam int unsigned SATURATED_DELAY = 5;
  localparam int unsigned SCALED_PRODUCT_W = PIX_W + RATIO_W;
  localparam int unsigned PARTIAL_W = PIX_W + RATIO_W / 2;
  localparam int unsigned DIFF_W = LIN_W + 1;
  localparam int unsigned THRESHOLD_W = GHOST_W + RATIO_W;
  localparam int unsigned WEIGHTED_W = WEIGHT_W + 1 + DIFF_W;
  localparam int unsigned SUM_W = LIN_W + 8 + 3;
  localparam logic [7:0] HALF = 8'd128;

  logic [LATENCY-1:0] valid_pipe;

  logic [CURVE_INDEX_W-1:0] curve_index;
  logic [CURVE_FRAC_W-1:0] curve_fraction;
  logic [WEIGHT_W-1:0] weight_value;
  logic [GHOST_W-1:0] ghost_value;

  logic [PARTIAL_W-1:0] scaled_low;
  logic [PARTIAL_W-1:0] scaled_high;
  logic [LIN_W-1:0] product_longer;
  logic [LIN_W-1:0] scaled;
  logic [LIN_W-1:0] scaled_longer;
  logic [LIN_W-1:0] diff_scaled;
  logic signed [DIFF_W-1:0] diff;
  logic [LIN_W-1:0] magnitude_scaled;
  logic signed [DIFF_W-1:0] magnitude_diff;
  logic [LIN_W-1:0] magnitude;
  logic [LIN_W-1:0] threshold_scaled;
  logic signed [DIFF_W-1:0] threshold_diff;
  logic [LIN_W-1:0] threshold_magnitude;
  logic [THRESHOLD_W-1:0] threshold;
  logic [WEIGHT_W-1:0] threshold_weight;
  logic [LIN_W-1:0] weight_scaled;
  logic signed [DIFF_W-1:0] weight_diff;
  logic [WEIGHT_W-1:0] weight;
  logic [LIN_W-1:0] product_scaled;
  logic signed [WEIGHTED_W-1:0] weighted;
  logic signed [SUM_W-1:0] sum;
  logic [SATURATED_DELAY-1:0] saturated_pipe;
  logic ghost_hit;

  // Carry valid
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];

  // Carry the saturation flag to the weight stage
  always_ff @(posedge clk) begin
    saturated_pipe <= {saturated_pipe[SATURATED_DELAY-2:0], longer_saturated};
  end

  // Look up weight and ghost threshold over the longer sample
  assign curve_index = CURVE_INDEX_W'(longer_sample >> CURVE_FRAC_W);
  assign curve_fraction = longer_sample[CURVE_FRAC_W-1:0];

  sqb_hdr_interp #(
      .KNOTS (MERGE_KNOTS),
      .KNOT_W(WEIGHT_W),
      .FRAC_W(CURVE_FRAC_W)
  ) u_weight_curve (
      .clk     (clk),
      .index   (curve_index),
      .fraction(curve_fraction),
      .knots   (weight_knots),
      .value   (weight_value)
  );

  sqb_hdr_interp #(
      .KNOTS (MERGE_KNOTS),
      .KNOT_W(GHOST_W),
      .FRAC_W(CURVE_FRAC_W)
  ) u_ghost_curve (
      .clk     (clk),
      .index   (curve_index),
      .fraction(curve_fraction),
      .knots   (ghost_knots),
      .value   (ghost_value)
  );

  // Scale the shorter sample by each byte of its ratio
  // The whole 12x16 product missed the clock at the slow corner, so the two partial products are
  // registered and added with the rounding in the next stage.
  always_ff @(posedge clk) begin
    scaled_low <= shorter_sample * shorter_ratio[RATIO_W/2-1:0];
    scaled_high <= shorter_sample * shorter_ratio[RATIO_W-1:RATIO_W/2];
    product_longer <= longer;
  end

  // Add them and round to E0 units
  always_ff @(posedge clk) begin
    scaled <= LIN_W'(((SCALED_PRODUCT_W + 1)'({scaled_high, 8'd0}) +
        (SCALED_PRODUCT_W + 1)'(scaled_low) + (SCALED_PRODUCT_W + 1)'(HALF)) >> 8);
    scaled_longer <= product_longer;
  end

  // Take the difference to the longer value
  always_ff @(posedge clk) begin
    diff <= $signed({1'b0, scaled_longer}) - $signed({1'b0, scaled});
    diff_scaled <= scaled;
  end

  // Take its magnitude
  always_ff @(posedge clk) begin
    magnitude <= diff[DIFF_W-1] ? LIN_W'(-diff) : LIN_W'(diff);
    magnitude_diff <= diff;
    magnitude_scaled <= diff_scaled;
  end

  // Scale the ghost threshold by the longer ratio
  always_ff @(posedge clk) begin
    threshold <= ghost_value * longer_ratio;
    threshold_weight <= weight_value;
    threshold_magnitude <= magnitude;
    threshold_diff <= magnitude_diff;
    threshold_scaled <= magnitude_scaled;
  end

  // Pick the weight by the rules in order
  // A stage that is not used takes weight one, which returns the longer value exactly.
  assign ghost_hit = {threshold_magnitude, 8'd0} > (LIN_W + 8)'(threshold);

  always_ff @(posedge clk) begin
    if (!enable) begin
      weight <= WEIGHT_W'(WEIGHT_ONE);
    end else if (saturated_pipe[SATURATED_DELAY-1]) begin
      weight <= '0;
    end else if (ghost_hit) begin
      weight <= WEIGHT_W'(WEIGHT_ONE);
    end else begin
      weight <= threshold_weight;
    end
    weight_diff   <= threshold_diff;
    weight_scaled <= threshold_scaled;
  end

  // Weight the difference
  always_ff @(posedge clk) begin
    weighted <= $signed({1'b0, weight}) * weight_diff;
    product_scaled <= weight_scaled;
  end

  // Round and add the scaled shorter value
  assign sum = $signed({3'b000, product_scaled, HALF}) + SUM_W'(weighted);

  always_ff @(posedge clk) begin
    merged <= sum[8+:LIN_W];
  end
endmodule
