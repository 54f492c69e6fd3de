// Statistics cover points

module sqb_hdr_stats_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic forward,
    input logic update_valid,
    input logic [$clog2(HIST_BINS)-1:0] update_bin
);
  // Back-to-back pixels in one bin take the forwarded count
  c_hist_forward :
  cover property (@(posedge clk) disable iff (!rst_n) forward);

  // Lowest and highest bins
  c_hist_bin_first :
  cover property (@(posedge clk) disable iff (!rst_n) update_valid && update_bin == '0);
  c_hist_bin_last :
  cover property (@(posedge clk) disable iff (!rst_n) update_valid && update_bin == '1);
endmodule
