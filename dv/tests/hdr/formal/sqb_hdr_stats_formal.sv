// Statistics proof harness

module sqb_hdr_stats_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input logic   start,
    input logic   active,
    input frame_t frame,

    // Input sample counts
    input logic count_valid,
    input logic count_saturated,
    input logic count_dark,

    // Output pixels
    input logic out_valid,
    input out_pos_t out_pos,
    input logic [PIX_W-1:0] out_pixel,

    // Record to the write DMA
    input logic stats_ready,

    // Bin whose count is followed, fixed after reset
    input logic [$clog2(HIST_BINS)-1:0] watch_bin
);
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_count_if count ();
  sqb_hdr_out_if out ();
  sqb_hdr_stats_if stats ();

  logic booted = 1'b0;
  logic [$clog2(HIST_BINS)-1:0] watch_first;

  // Drive the free inputs
  assign cfg.start = start;
  assign cfg.active = active;
  assign cfg.frame = frame;
  assign count.valid = count_valid;
  assign count.saturated = count_saturated;
  assign count.dark = count_dark;
  assign out.valid = out_valid;
  assign out.pos = out_pos;
  assign out.pixel = out_pixel;
  assign stats.ready = stats_ready;

  sqb_hdr_stats u_stats (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .count(count),
      .out  (out),
      .stats(stats)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end

  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end

  // Hold the followed bin
  always_ff @(posedge clk) begin
    if (!booted) begin
      watch_first <= watch_bin;
    end
  end

  always_comb begin
    if (booted) begin
      a_watch_fixed : assume (watch_bin == watch_first);
    end
  end

  // Check the unit
  sqb_hdr_stats_prop u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (cfg.start),
      .out_valid   (out.valid),
      .out_pixel   (out.pixel),
      .watch_bin   (watch_bin),
      .bin         (u_stats.bin),
      .bin_valid   (u_stats.bin_valid),
      .update_valid(u_stats.update_valid),
      .update_bin  (u_stats.update_bin),
      .update_value(u_stats.update_value),
      .histogram   (u_stats.histogram),
      .pixel_count (u_stats.pixel_count)
  );
endmodule
