// Statistics proof properties

module sqb_hdr_stats_prop
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic out_valid,
    input logic [PIX_W-1:0] out_pixel,
    input logic [$clog2(HIST_BINS)-1:0] watch_bin,
    input logic [$clog2(HIST_BINS)-1:0] bin,
    input logic bin_valid,
    input logic update_valid,
    input logic [$clog2(HIST_BINS)-1:0] update_bin,
    input logic [COUNT_W-1:0] update_value,
    input logic [HIST_BINS-1:0][COUNT_W-1:0] histogram,
    input logic [COUNT_W-1:0] pixel_count
);
  localparam int unsigned COUNT_DELAY = 2;
  localparam int unsigned BIN_W = $clog2(HIST_BINS);

  logic [COUNT_DELAY-1:0] valid_pipe;
  logic [BIN_W-1:0] bin_first;
  logic [BIN_W-1:0] bin_second;
  logic [COUNT_W-1:0] counted;
  logic [COUNT_W-1:0] watched;
  logic [COUNT_W-1:0] bin_sum;

  // Count output pixels since the frame start, as they reach the bins
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      valid_pipe <= '0;
      counted <= '0;
    end else begin
      valid_pipe <= {valid_pipe[0], out_valid};
      counted <= counted + COUNT_W'(valid_pipe[COUNT_DELAY-1]);
    end
  end

  // Count those of one chosen bin
  always_ff @(posedge clk) begin
    bin_first  <= out_pixel[PIX_W-1-:BIN_W];
    bin_second <= bin_first;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      watched <= '0;
    end else if (valid_pipe[COUNT_DELAY-1] && bin_second == watch_bin) begin
      watched <= watched + COUNT_W'(1);
    end
  end

  // Add up the bins
  always_comb begin
    bin_sum = '0;
    for (int b = 0; b < HIST_BINS; b++) begin
      bin_sum += histogram[b];
    end
  end

  // Bins add up to the pixels counted
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_bins_add_up : assert (bin_sum == counted);
      p_pixel_count : assert (pixel_count == counted);
    end
  end

  // Each bin holds the pixels that fell in it
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_bin_count : assert (histogram[watch_bin] == watched);
    end
  end

  // Pipeline in step with the count, and the read count current
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_pipe_bin : assert (bin_valid == valid_pipe[0]);
      p_pipe_update : assert (update_valid == valid_pipe[1]);
      p_pipe_index : assert (!bin_valid || bin == bin_first);
      p_pipe_update_index : assert (!update_valid || update_bin == bin_second);
      p_update_current : assert (!update_valid || update_value == histogram[update_bin]);
    end
  end

  // Reach a count with pixels in two bins
  logic [HIST_BINS-1:0] filled;

  always_comb begin
    for (int b = 0; b < HIST_BINS; b++) begin
      filled[b] = histogram[b] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_two_bins : cover ($countones(filled) >= 2 && counted >= COUNT_W'(3));
    end
  end
endmodule
