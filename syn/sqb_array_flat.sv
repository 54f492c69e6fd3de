// XNOR-popcount array with flat ports

module sqb_array_flat
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Layer context
    input  layer_t layer_cfg,
    input  logic   layer_start,
    input  logic   layer_flush,
    output logic   array_idle,

    // Gathered vectors
    input logic vec_valid,
    input issue_t vec_cmd,
    input logic [VEC_BITS-1:0] vec_data,
    input logic [VEC_WORDS-1:0] vec_live,
    input logic [VW_W-1:0] vec_live_count,
    input logic [SEGS-1:0][SEG_CNT_W-1:0] vec_ones,

    // Weight rows
    input logic wrow_valid,
    input logic [LANES-1:0][VEC_BITS-1:0] wrow_data,

    // Pixel sums
    output logic sum_valid,
    output pix_tag_t sum_tag,
    output logic signed [LANES-1:0][ACC_W-1:0] sum_data
);

  sqb_layer_if layer_bus ();
  sqb_vec_if vec_bus ();
  sqb_wrow_if wrow_bus ();
  sqb_sum_if sum_bus ();

  // Drive the unit inputs
  assign layer_bus.cfg = layer_cfg;
  assign layer_bus.layer_start = layer_start;
  assign layer_bus.flush = layer_flush;
  assign vec_bus.valid = vec_valid;
  assign vec_bus.cmd = vec_cmd;
  assign vec_bus.data = vec_data;
  assign vec_bus.live = vec_live;
  assign vec_bus.live_count = vec_live_count;
  assign vec_bus.ones = vec_ones;
  assign wrow_bus.valid = wrow_valid;
  assign wrow_bus.data = wrow_data;

  sqb_array u_array (
      .clk  (clk),
      .rst_n(rst_n),
      .layer(layer_bus.array),
      .vec  (vec_bus.array),
      .wrow (wrow_bus.array),
      .sum  (sum_bus.array)
  );

  // Return the unit outputs
  assign array_idle = layer_bus.array_idle;
  assign sum_valid = sum_bus.valid;
  assign sum_tag = sum_bus.tag;
  assign sum_data = sum_bus.sum;
endmodule
