// Curve interpolation

module sqb_hdr_interp #(
    parameter int unsigned KNOTS   = 17,
    parameter int unsigned KNOT_W  = 12,
    parameter int unsigned FRAC_W  = 8,
    parameter int unsigned INDEX_W = $clog2(KNOTS)
) (
    input logic clk,
    input logic [INDEX_W-1:0] index,
    input logic [FRAC_W-1:0] fraction,
    input logic [KNOTS-1:0][KNOT_W-1:0] knots,
    output logic [KNOT_W-1:0] value
);
  localparam int unsigned DELTA_W = KNOT_W + 1;
  localparam int unsigned PRODUCT_W = DELTA_W + FRAC_W + 1;
  localparam int unsigned SUM_W = KNOT_W + FRAC_W + 2;
  localparam logic [FRAC_W-1:0] HALF = FRAC_W'(1 << (FRAC_W - 1));
  localparam int unsigned PADDED = 1 << INDEX_W;

  logic [PADDED-1:0][KNOT_W-1:0] padded;
  logic [INDEX_W-1:0] next_index;
  logic [KNOT_W-1:0] low_knot;
  logic [KNOT_W-1:0] high_knot;
  logic [FRAC_W-1:0] lookup_fraction;
  logic [KNOT_W-1:0] delta_base;
  logic signed [DELTA_W-1:0] delta;
  logic [FRAC_W-1:0] delta_fraction;
  logic [KNOT_W-1:0] product_base;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [SUM_W-1:0] sum;

  // Pad the knots to a power of two, so that no index reads past the end
  assign padded = (PADDED * KNOT_W)'(knots);
  assign next_index = index + 1'b1;

  // Register the two knots of the segment
  always_ff @(posedge clk) begin
    low_knot <= padded[index];
    high_knot <= padded[next_index];
    lookup_fraction <= fraction;
  end

  // Take the step between them
  always_ff @(posedge clk) begin
    delta <= $signed({1'b0, high_knot}) - $signed({1'b0, low_knot});
    delta_base <= low_knot;
    delta_fraction <= lookup_fraction;
  end

  // Scale the step by the fraction
  always_ff @(posedge clk) begin
    product <= PRODUCT_W'(delta * $signed({1'b0, delta_fraction}));
    product_base <= delta_base;
  end

  // Round and add the base knot
  // The base is placed above the fraction bits with the half added in its low bits, so rounding
  // and the add take one adder.
  assign sum = $signed({2'b00, product_base, HALF}) + SUM_W'(product);

  always_ff @(posedge clk) begin
    value <= sum[FRAC_W+:KNOT_W];
  end
endmodule
