// Statistics proof properties

module sqb_hdr_stats_read_prop
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic update_valid,
    input logic [$clog2(HIST_BINS)-1:0] update_bin,
    input logic [COUNT_W-1:0] update_value,
    input logic [HIST_BINS-1:0][COUNT_W-1:0] histogram
);

  // Read the current count of the bin being written
  always_ff @(posedge clk) begin
    if (rst_n && update_valid) begin
      p_read_current : assert (update_value == histogram[update_bin]);
    end
  end

  // Reach two pixels in one bin on consecutive cycles
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_forward : cover (update_valid && update_value == COUNT_W'(2));
    end
  end
endmodule
