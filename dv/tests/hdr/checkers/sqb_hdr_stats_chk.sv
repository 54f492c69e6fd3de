// Statistics invariants

module sqb_hdr_stats_chk
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [DIM_W-1:0] width,
    input logic [DIM_W-1:0] height,
    input logic out_valid,
    input out_pos_t out_pos,
    input logic update_valid,
    input logic [$clog2(HIST_BINS)-1:0] update_bin,
    input logic [COUNT_W-1:0] update_value,
    input logic [PIX_W-1:0] out_pixel,
    input logic [HIST_BINS-1:0][COUNT_W-1:0] histogram,
    input logic [COUNT_W-1:0] pixel_count,
    input logic record_valid,
    input logic record_ready,
    input logic [AXI_DW-1:0] record_data,
    input logic record_last
);
  localparam int unsigned COUNT_DELAY = 2;

  logic [COUNT_W-1:0] bin_sum;
  logic last_pixel;
  logic [COUNT_DELAY-1:0] last_pipe;
  logic last_counted;
  logic [$clog2(STATS_BEATS+1)-1:0] beats_taken;
  logic [COUNT_DELAY-1:0] pixel_pipe;
  logic [COUNT_DELAY-1:0][$clog2(HIST_BINS)-1:0] bin_pipe;
  logic [COUNT_W-1:0] pixels_counted;
  logic [HIST_BINS-1:0][COUNT_W-1:0] bin_counted;

  // Add up the bins
  always_comb begin
    bin_sum = '0;
    for (int b = 0; b < HIST_BINS; b++) begin
      bin_sum += histogram[b];
    end
  end

  // Note when the frame's last pixel has been counted
  assign last_pixel = out_valid && DIM_W'(out_pos.x) == width - DIM_W'(1) &&
      DIM_W'(out_pos.y) == height - DIM_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      last_pipe <= '0;
      last_counted <= 1'b0;
      beats_taken <= '0;
    end else begin
      last_pipe <= {last_pipe[COUNT_DELAY-2:0], last_pixel};
      if (last_pipe[COUNT_DELAY-1]) begin
        last_counted <= 1'b1;
      end
      if (record_valid && record_ready) begin
        beats_taken <= record_last ? '0 : beats_taken + 1'b1;
      end
    end
  end

  // Check the count read for a bin is never stale
  a_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid |-> update_value == histogram[update_bin]);
  // Count output pixels since the frame start, and those of each bin, as they reach the bins
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pixel_pipe <= '0;
      pixels_counted <= '0;
      bin_counted <= '0;
    end else begin
      pixel_pipe <= {pixel_pipe[COUNT_DELAY-2:0], out_valid};
      if (pixel_pipe[COUNT_DELAY-1]) begin
        pixels_counted <= pixels_counted + COUNT_W'(1);
        bin_counted[bin_pipe[COUNT_DELAY-1]] <= bin_counted[bin_pipe[COUNT_DELAY-1]] + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    bin_pipe <= {bin_pipe[COUNT_DELAY-2:0], out_pixel[PIX_W-1-:$clog2(HIST_BINS)]};
  end

  // Check the bins add up to the output pixels since the frame start, and each bin holds its own
  a_bins_add_up_pixels :
  assert property (@(posedge clk) disable iff (!rst_n) bin_sum == pixels_counted);

  a_bin_counts :
  assert property (@(posedge clk) disable iff (!rst_n) histogram == bin_counted);

  // Check the bins add up to the pixels counted
  a_bins_add_up :
  assert property (@(posedge clk) disable iff (!rst_n) bin_sum == pixel_count);

  // Check the record follows the last pixel and no pixel arrives under it
  a_record_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> last_counted);

  a_no_pixel_during_record :
  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> !out_valid);

  // Check a beat is held until taken
  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && !record_ready && !start |=>
      record_valid && $stable(
      record_data
  ) && $stable(
      record_last
  ));

  // Check the record has exactly its beats
  a_record_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && record_ready |-> record_last == (beats_taken == STATS_BEATS - 1));
endmodule
