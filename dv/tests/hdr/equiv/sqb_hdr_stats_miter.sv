// Frame statistics against their mutated copy

module sqb_hdr_stats_miter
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
    input logic stats_ready
);
  localparam int unsigned COPIES = 2;

  sqb_hdr_cfg_if cfg[COPIES] ();
  sqb_hdr_count_if count[COPIES] ();
  sqb_hdr_out_if out[COPIES] ();
  sqb_hdr_stats_if stats[COPIES] ();

  // Drive both copies from one set of inputs
  for (genvar c = 0; c < COPIES; c++) begin : g_drive
    assign cfg[c].start = start;
    assign cfg[c].active = active;
    assign cfg[c].frame = frame;
    assign count[c].valid = count_valid;
    assign count[c].saturated = count_saturated;
    assign count[c].dark = count_dark;
    assign out[c].valid = out_valid;
    assign out[c].pos = out_pos;
    assign out[c].pixel = out_pixel;
    assign stats[c].ready = stats_ready;
  end

  sqb_hdr_stats u_design (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg[0]),
      .count(count[0]),
      .out  (out[0]),
      .stats(stats[0])
  );

  sqb_hdr_stats_mutant u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg[1]),
      .count(count[1]),
      .out  (out[1]),
      .stats(stats[1])
  );

  // Start both copies from reset, and count the first cycles after it
  logic started;
  logic [1:0] age;

  initial started = 1'b0;
  initial age = '0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (started && age != 2'd3) age <= age + 2'd1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Compare valid and last always, and the record beat while valid is high
  // The record register is not reset, so each copy starts it at its own value.
  always_comb begin
    if (started) begin
      assert (stats[0].valid == stats[1].valid);
      assert (stats[0].last == stats[1].last);
      if (stats[0].valid) assert (stats[0].data == stats[1].data);
    end
  end

  // Hold every other register equal, so that the proof closes by induction
  // The bin and its read count are not reset, and match once they have been loaded after reset.
  always_comb begin
    if (started) begin
      assert (u_design.bin_valid == u_mutant.bin_valid);
      if (u_design.bin_valid) assert (u_design.bin_last == u_mutant.bin_last);
      assert (u_design.update_valid == u_mutant.update_valid);
      assert (u_design.update_last == u_mutant.update_last);
      assert (u_design.histogram == u_mutant.histogram);
      assert (u_design.pixel_count == u_mutant.pixel_count);
      assert (u_design.saturated_count == u_mutant.saturated_count);
      assert (u_design.dark_count == u_mutant.dark_count);
      assert (u_design.state == u_mutant.state);
      assert (u_design.beat == u_mutant.beat);
    end
    if (age >= 2'd1) assert (u_design.bin == u_mutant.bin);
    if (age >= 2'd2) assert (u_design.update_bin == u_mutant.update_bin);
    if (age >= 2'd2) assert (u_design.update_value == u_mutant.update_value);
  end
endmodule
