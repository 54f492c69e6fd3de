// Merge and tone cover points

module sqb_hdr_merge_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic below_black,
    input logic count_valid,
    input logic count_saturated,
    input logic count_dark
);
  // Black level clamp and sample counts
  c_black_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) live && below_black);
  c_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && count_saturated);
  c_count_dark :
  cover property (@(posedge clk) disable iff (!rst_n) count_valid && count_dark);
endmodule
