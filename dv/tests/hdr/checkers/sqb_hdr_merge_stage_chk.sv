// Merge stage invariants

module sqb_hdr_merge_stage_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned THRESHOLD_W = 28,
    parameter int unsigned WEIGHTED_W  = 31,
    parameter int unsigned SUM_W       = 31
) (
    input logic clk,
    input logic rst_n,
    input logic curve_valid,
    input logic [WEIGHT_W-1:0] weight_value,
    input logic [GHOST_W-1:0] ghost_value,
    input logic [RATIO_W-1:0] longer_ratio,
    input logic signed [LIN_W:0] diff,
    input logic product_valid,
    input logic [THRESHOLD_W-1:0] threshold,
    input logic signed [WEIGHTED_W-1:0] curve_weighted,
    input logic sum_valid,
    input logic signed [SUM_W-1:0] sum
);
  logic [THRESHOLD_W-1:0] threshold_full;
  logic signed [WEIGHTED_W-1:0] curve_full;

  // Form both products whole
  assign threshold_full = ghost_value * longer_ratio;
  assign curve_full = $signed({1'b0, weight_value}) * diff;

  // Check the curve weight stays within one
  a_weight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      curve_valid |-> weight_value <= WEIGHT_W'(WEIGHT_ONE));

  // Check the joined parts equal the whole products
  a_threshold_joined :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> threshold == $past(
      threshold_full, 2
  ));

  a_curve_joined :
  assert property (@(posedge clk) disable iff (!rst_n) product_valid |-> curve_weighted == $past(
      curve_full, 2
  ));

  // Check the merged value stays below 2^20 before it is cut to width
  a_merged_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid |-> sum >= 0 && sum < (SUM_W'(1) <<< (LIN_W + 8)));
endmodule
