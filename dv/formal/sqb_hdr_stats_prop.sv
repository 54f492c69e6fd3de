// Statistics proof properties

module sqb_hdr_stats_prop
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic update_valid,
    input logic [$clog2(HIST_BINS)-1:0] update_bin,
    input logic [COUNT_W-1:0] update_value,
    input logic [HIST_BINS-1:0][COUNT_W-1:0] histogram,
    input logic [COUNT_W-1:0] pixel_count
);
  logic [COUNT_W-1:0] bin_sum;

  // Add up the bins
  always_comb begin
    bin_sum = '0;
    for (int b = 0; b < HIST_BINS; b++) begin
      bin_sum = bin_sum + histogram[b];
    end
  end

  // Read the current count of the bin being written
  always_ff @(posedge clk) begin
    if (rst_n && update_valid) begin
      p_read_current : assert (update_value == histogram[update_bin]);
    end
  end

  // Bins add up to the pixels written
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_sum_pixels : assert (bin_sum == pixel_count);
    end
  end

  // Reach two pixels in one bin on consecutive cycles
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_forward : cover (update_valid && update_value == COUNT_W'(2));
    end
  end
endmodule
