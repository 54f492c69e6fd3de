// Statistics proof harness

module sqb_hdr_stats_read_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [DIM_W-1:0] width,
    input logic [DIM_W-1:0] height,
    input logic [15:0] frame_id,
    input logic count_valid,
    input logic count_saturated,
    input logic count_dark,
    input logic out_valid,
    input logic [X_W-1:0] out_x,
    input logic [Y_W-1:0] out_y,
    input logic [PIX_W-1:0] out_pixel,
    input logic stats_ready
);
  logic booted = 1'b0;

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_count_if count ();
  sqb_hdr_out_if out ();
  sqb_hdr_stats_if stats ();

  // Drive free inputs
  always_comb begin
    cfg.frame = '0;
    cfg.frame.width = width;
    cfg.frame.height = height;
    cfg.frame.frame_id = frame_id;
  end
  assign cfg.start = start;
  assign cfg.active = 1'b1;
  assign count.valid = count_valid;
  assign count.saturated = count_saturated;
  assign count.dark = count_dark;
  assign out.valid = out_valid;
  assign out.pos.x = out_x;
  assign out.pos.y = out_y;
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

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end

  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end

  bind sqb_hdr_stats sqb_hdr_stats_read_prop u_stats_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .update_valid(update_valid),
      .update_bin  (update_bin),
      .update_value(update_value),
      .histogram   (histogram)
  );
endmodule
