// Array cover points

module sqb_array_cov
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input layer_t cfg,
    input logic vec_valid,
    input issue_t vec_cmd,
    input logic [VW_W-1:0] vec_live_count,
    input logic plane_mode,
    input logic acc_valid,
    input logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] acc_next
);
  localparam int signed NEAR_BOUND = BIN_SUM_BOUND - 2;

  logic near_max;
  logic near_min;
  int chunk_words;

  // Binary sums one step from either bound
  always_comb begin
    near_max = 1'b0;
    near_min = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if ($signed(acc_next[l][0]) >= $signed(ACC_W'(NEAR_BOUND))) begin
        near_max = 1'b1;
      end
      if ($signed(acc_next[l][0]) <= -$signed(ACC_W'(NEAR_BOUND))) begin
        near_min = 1'b1;
      end
    end
  end

  // Words of the window that fall in the vector's chunk
  always_comb begin
    chunk_words = int'(cfg.window_words) - int'(vec_cmd.chunk) * int'(VEC_WORDS);
    if (chunk_words > int'(VEC_WORDS)) begin
      chunk_words = int'(VEC_WORDS);
    end
  end

  c_acc_near_max :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && !plane_mode && near_max);
  c_acc_near_min :
  cover property (@(posedge clk) disable iff (!rst_n) acc_valid && !plane_mode && near_min);

  // Right border of a stride-2 layer on an odd width, with taps masked
  c_s2_odd_width_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
      vec_valid && cfg.mode == MODE_BIN && cfg.s == 2'd2 && cfg.in_w[0] && cfg.k != 3'd1 &&
      vec_cmd.ox == cfg.conv_w - 1'b1 && int'(vec_live_count) < chunk_words);

  // Last chunk of a 3x3 window on 32 channels, holding one live word
  c_k3_cin32_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      vec_valid && cfg.mode == MODE_BIN && cfg.k == 3'd3 && cfg.cin == 9'd32 &&
      vec_cmd.chunk == cfg.chunks - 1'b1 && chunk_words == 1 && vec_live_count == VW_W'(1));
endmodule
