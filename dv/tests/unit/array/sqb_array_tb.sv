// Array unit harness

module sqb_array_tb
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] mode,
    input logic flush,
    input logic vec_valid,
    input logic [GRP_W-1:0] cmd_group,
    input logic cmd_slot,
    input logic [DIM_W-1:0] cmd_ox,
    input logic [DIM_W-1:0] cmd_oy,
    input logic [CHUNK_W-1:0] cmd_chunk,
    input logic cmd_first,
    input logic cmd_last,
    input logic cmd_group_last,
    input logic cmd_layer_last,
    input logic [VEC_BITS-1:0] vec_data,
    input logic [VEC_WORDS-1:0] vec_live,
    input logic [VW_W-1:0] vec_live_count,
    input logic [SEGS*SEG_CNT_W-1:0] vec_ones,
    input logic wrow_valid,
    input logic [LANES*VEC_BITS-1:0] wrow_data,
    output logic sum_valid,
    output logic [GRP_W-1:0] sum_group,
    output logic sum_slot,
    output logic [DIM_W-1:0] sum_ox,
    output logic [DIM_W-1:0] sum_oy,
    output logic sum_group_last,
    output logic sum_layer_last,
    output logic [LANES*ACC_W-1:0] sum_data,
    output logic array_idle
);
  sqb_layer_if layer_bus ();
  sqb_vec_if vec_bus ();
  sqb_wrow_if wrow_bus ();
  sqb_sum_if sum_bus ();

  // Drive the layer context
  always_comb begin
    layer_bus.cfg = '0;
    layer_bus.cfg.mode = mode_e'(mode);
  end
  assign layer_bus.flush = flush;
  assign layer_bus.layer_start = 1'b0;

  // Drive the vector and weight row
  assign vec_bus.valid = vec_valid;
  assign vec_bus.cmd.group = cmd_group;
  assign vec_bus.cmd.slot = cmd_slot;
  assign vec_bus.cmd.ox = cmd_ox;
  assign vec_bus.cmd.oy = cmd_oy;
  assign vec_bus.cmd.chunk = cmd_chunk;
  assign vec_bus.cmd.first = cmd_first;
  assign vec_bus.cmd.last = cmd_last;
  assign vec_bus.cmd.group_last = cmd_group_last;
  assign vec_bus.cmd.layer_last = cmd_layer_last;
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

  // Flatten the sums
  assign sum_valid = sum_bus.valid;
  assign sum_group = sum_bus.tag.group;
  assign sum_slot = sum_bus.tag.slot;
  assign sum_ox = sum_bus.tag.ox;
  assign sum_oy = sum_bus.tag.oy;
  assign sum_group_last = sum_bus.tag.group_last;
  assign sum_layer_last = sum_bus.tag.layer_last;
  assign sum_data = sum_bus.sum;
  assign array_idle = layer_bus.array_idle;
endmodule
