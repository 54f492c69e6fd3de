// Merge stage invariants

module sqb_hdr_merge_stage_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned SUM_W = 31
) (
    input logic clk,
    input logic rst_n,
    input logic weight_valid,
    input logic [WEIGHT_W-1:0] weight,
    input logic sum_valid,
    input logic signed [SUM_W-1:0] sum
);
  // Check the weight stays within one
  a_weight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) weight_valid |-> weight <= WEIGHT_W'(WEIGHT_ONE));

  // Check the merged value stays below 2^20 before it is cut to width
  a_merged_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid |-> sum >= 0 && sum < (SUM_W'(1) <<< (LIN_W + 8)));
endmodule
