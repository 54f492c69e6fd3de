// HDR statistics with flat ports

module sqb_hdr_stats_flat
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Running frame
    input frame_t cfg_frame,
    input logic   cfg_start,
    input logic   cfg_active,

    // Pixel counts from the merge
    input logic count_valid,
    input logic count_saturated,
    input logic count_dark,

    // Output pixels
    input logic out_valid,
    input out_pos_t out_pos,
    input logic [PIX_W-1:0] out_pixel,

    // Statistics beats into the write DMA
    output logic stats_valid,
    input logic stats_ready,
    output logic [AXI_DW-1:0] stats_data,
    output logic stats_last
);

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_count_if count ();
  sqb_hdr_out_if out ();
  sqb_hdr_stats_if stats ();

  // Drive the unit inputs
  assign cfg.frame = cfg_frame;
  assign cfg.start = cfg_start;
  assign cfg.active = cfg_active;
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
      .cfg  (cfg.unit),
      .count(count.stats),
      .out  (out.sink),
      .stats(stats.stats)
  );

  // Return the unit outputs
  assign stats_valid = stats.valid;
  assign stats_data  = stats.data;
  assign stats_last  = stats.last;
endmodule
