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
  localparam int unsigned SATURATED_DELAY = 6;
  localparam int unsigned RATIO_PART_W = RATIO_W / 2;
  localparam int unsigned SCALED_PART_W = PIX_W + RATIO_PART_W;
  localparam int unsigned SCALED_SUM_W = SCALED_PART_W + RATIO_PART_W + 1;
  localparam int unsigned GHOST_PART_W = GHOST_W + RATIO_PART_W;
  localparam int unsigned DIFF_W = LIN_W + 1;
  localparam int unsigned DIFF_LOW_W = 8;
  localparam int unsigned DIFF_HIGH_W = DIFF_W - DIFF_LOW_W;
  localparam int unsigned THRESHOLD_W = GHOST_W + RATIO_W;
  localparam int unsigned WEIGHTED_HIGH_W = WEIGHT_W + 1 + DIFF_HIGH_W;
  localparam int unsigned WEIGHTED_LOW_W = WEIGHT_W + DIFF_LOW_W;
  localparam int unsigned WEIGHTED_W = WEIGHT_W + 1 + DIFF_W;
  localparam int unsigned SUM_W = LIN_W + 8 + 3;
  localparam logic [7:0] HALF = 8'd128;

  logic [LATENCY-1:0] valid_pipe;

  logic [CURVE_INDEX_W-1:0] curve_index;
  logic [CURVE_FRAC_W-1:0] curve_fraction;
  logic [WEIGHT_W-1:0] weight_value;
  logic [GHOST_W-1:0] ghost_value;

  logic [SCALED_PART_W-1:0] scaled_high;
  logic [SCALED_PART_W-1:0] scaled_low;
  logic [LIN_W-1:0] product_longer;
  logic [LIN_W-1:0] scaled;
  logic [LIN_W-1:0] scaled_longer;
  logic [LIN_W-1:0] diff_scaled;
  logic signed [DIFF_W-1:0] diff;
  logic [LIN_W-1:0] magnitude_scaled;
  logic signed [DIFF_W-1:0] magnitude_diff;
  logic [LIN_W-1:0] magnitude;
  logic [GHOST_PART_W-1:0] ghost_high;
  logic [GHOST_PART_W-1:0] ghost_low;
  logic signed [WEIGHTED_HIGH_W-1:0] curve_high;
  logic [WEIGHTED_LOW_W-1:0] curve_low;
  logic [LIN_W-1:0] partial_magnitude;
  logic signed [DIFF_W-1:0] partial_diff;
  logic [LIN_W-1:0] partial_scaled;
  logic [THRESHOLD_W-1:0] threshold;
  logic signed [WEIGHTED_W-1:0] curve_weighted;
  logic [LIN_W-1:0] threshold_magnitude;
  logic signed [DIFF_W-1:0] threshold_diff;
  logic [LIN_W-1:0] threshold_scaled;
  logic ghost_hit;
  logic signed [WEIGHTED_W-1:0] weighted;
  logic [LIN_W-1:0] product_scaled;
  logic signed [SUM_W-1:0] sum;
  logic [SATURATED_DELAY-1:0] saturated_pipe;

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
  always_ff @(posedge clk) begin
    scaled_high <= shorter_sample * shorter_ratio[RATIO_W-1:RATIO_PART_W];
    scaled_low <= shorter_sample * shorter_ratio[RATIO_PART_W-1:0];
    product_longer <= longer;
  end

  // Join the bytes and round to E0 units
  // The high product sits above the half, so joining and rounding take one adder.
  always_ff @(posedge clk) begin
    scaled <= LIN_W'((SCALED_SUM_W'({scaled_high, HALF}) + SCALED_SUM_W'(scaled_low)) >> 8);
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

  // Multiply the ghost curve by each byte of the longer ratio
  always_ff @(posedge clk) begin
    ghost_high <= ghost_value * longer_ratio[RATIO_W-1:RATIO_PART_W];
    ghost_low  <= ghost_value * longer_ratio[RATIO_PART_W-1:0];
  end

  // Multiply the difference by the curve weight in two parts
  // The curve product is formed before the rules pick the weight, so that the pick selects a
  // finished product. The other two outcomes, 0 and 256, need no multiply.
  always_ff @(posedge clk) begin
    curve_high <= $signed({1'b0, weight_value}) * $signed(magnitude_diff[DIFF_W-1:DIFF_LOW_W]);
    curve_low <= weight_value * magnitude_diff[DIFF_LOW_W-1:0];
    partial_magnitude <= magnitude;
    partial_diff <= magnitude_diff;
    partial_scaled <= magnitude_scaled;
  end

  // Join the parts of both products
  always_ff @(posedge clk) begin
    threshold <= {ghost_high, 8'd0} + THRESHOLD_W'(ghost_low);
    curve_weighted <= $signed({curve_high, 8'd0}) + $signed(WEIGHTED_W'(curve_low));
    threshold_magnitude <= partial_magnitude;
    threshold_diff <= partial_diff;
    threshold_scaled <= partial_scaled;
  end

  // Pick the weighted difference by the rules in order
  // A stage that is not used takes weight one, which returns the longer value exactly.
  assign ghost_hit = {threshold_magnitude, 8'd0} > (LIN_W + 8)'(threshold);

  always_ff @(posedge clk) begin
    if (!enable) begin
      weighted <= WEIGHTED_W'($signed({threshold_diff, 8'd0}));
    end else if (saturated_pipe[SATURATED_DELAY-1]) begin
      weighted <= '0;
    end else if (ghost_hit) begin
      weighted <= WEIGHTED_W'($signed({threshold_diff, 8'd0}));
    end else begin
      weighted <= curve_weighted;
    end
    product_scaled <= threshold_scaled;
  end

  // Round and add the scaled shorter value
  assign sum = $signed({3'b000, product_scaled, HALF}) + SUM_W'(weighted);

  always_ff @(posedge clk) begin
    merged <= sum[8+:LIN_W];
  end
endmodule
