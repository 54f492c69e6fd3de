// Merge stage cover points

module sqb_hdr_merge_stage_cov (
    input logic clk,
    input logic rst_n,
    input logic decide,
    input logic saturated,
    input logic ghost
);
  // Weight rules, in their order
  c_merge_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) decide && saturated && !ghost);
  c_merge_saturated_ghost :
  cover property (@(posedge clk) disable iff (!rst_n) decide && saturated && ghost);
  c_merge_ghost :
  cover property (@(posedge clk) disable iff (!rst_n) decide && !saturated && ghost);
  c_merge_curve_weight :
  cover property (@(posedge clk) disable iff (!rst_n) decide && !saturated && !ghost);
endmodule
