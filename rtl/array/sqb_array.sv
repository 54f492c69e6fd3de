// XNOR-popcount array

module sqb_array
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_layer_if.array layer,
    sqb_vec_if.array vec,
    sqb_wrow_if.array wrow,
    sqb_sum_if.array sum
);
  localparam int unsigned TOTAL_W = $clog2(VEC_BITS) + 2;
  localparam int unsigned PLANE_W = 3;
  localparam int unsigned EMIT_W = $clog2(SEGS + 1);
  localparam int unsigned DIFF_W = SEG_CNT_W + 2;

  typedef struct packed {
    logic first;
    logic last;
    pix_tag_t tag;
  } stage_ctl_t;

  logic plane_mode;
  logic [VEC_BITS-1:0] live_bits;
  stage_ctl_t in_ctl;

  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  stage_ctl_t s1_ctl;
  stage_ctl_t s2_ctl;
  stage_ctl_t s3_ctl;
  logic [PLANE_W-1:0] s1_plane;
  logic [PLANE_W-1:0] s2_plane;
  logic [VW_W-1:0] s1_live_count;
  logic [VW_W-1:0] s2_live_count;
  logic [SEGS-1:0][SEG_CNT_W-1:0] s1_ones;
  logic [SEGS-1:0][SEG_CNT_W-1:0] s2_ones;
  logic signed [TOTAL_W-1:0] s2_bias;

  logic [LANES-1:0][VEC_BITS-1:0] gated;
  logic [LANES-1:0][SEGS-1:0][SEG_CNT_W-1:0] seg_count;
  logic signed [LANES-1:0][TOTAL_W-1:0] bin_total;
  logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] plane_term;
  logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] s3_plane_term;
  logic s3_plane_mode;

  logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] addend;
  logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] acc_next;
  logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] acc_q;
  logic pixel_open;

  logic signed [SEGS-2:0][LANES-1:0][ACC_W-1:0] hold;
  logic [EMIT_W-1:0] emit_left;
  logic emit_group_last;
  logic emit_layer_last;
  logic out_valid;
  pix_tag_t out_tag;
  logic signed [LANES-1:0][ACC_W-1:0] out_sum;

  assign plane_mode = (layer.cfg.mode == MODE_PLANE);

  // Expand the live-word mask
  always_comb begin
    for (int w = 0; w < VEC_WORDS; w++) begin
      live_bits[32*w+:32] = {32{vec.live[w]}};
    end
  end

  // Gate XNOR or AND per lane
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (plane_mode) begin
        gated[l] = vec.data & wrow.data[l] & live_bits;
      end else begin
        gated[l] = ~(vec.data ^ wrow.data[l]) & live_bits;
      end
    end
  end

  // Tag the vector
  always_comb begin
    in_ctl.first = vec.cmd.first;
    in_ctl.last = vec.cmd.last;
    in_ctl.tag.group = vec.cmd.group;
    in_ctl.tag.slot = vec.cmd.slot;
    in_ctl.tag.ox = vec.cmd.ox;
    in_ctl.tag.oy = vec.cmd.oy;
    in_ctl.tag.group_last = vec.cmd.group_last;
    in_ctl.tag.layer_last = vec.cmd.layer_last;
  end

  // Popcount trees
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    sqb_popcount #(
        .WIDTH  (VEC_BITS),
        .TOTAL_W(TOTAL_W)
    ) u_popcount (
        .clk      (clk),
        .bits     (gated[l]),
        .bias     (s2_bias),
        .seg_count(seg_count[l]),
        .total    (bin_total[l])
    );
  end

  // Move control along the tree
  always_ff @(posedge clk) begin
    if (!rst_n || layer.flush) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= vec.valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_ctl <= in_ctl;
    s1_plane <= vec.cmd.chunk[PLANE_W-1:0];
    s1_live_count <= vec.live_count;
    s1_ones <= vec.ones;
    s2_ctl <= s1_ctl;
    s2_plane <= s1_plane;
    s2_live_count <= s1_live_count;
    s2_ones <= s1_ones;
    s3_ctl <= s2_ctl;
    s3_plane_mode <= plane_mode;
  end

  // Offset each live word by 16 so that twice the total is 2*pop - 32*live
  assign s2_bias = -$signed(TOTAL_W'({s2_live_count, 4'b0000}));

  // Form plane terms
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < SEGS; i++) begin
        logic signed [DIFF_W-1:0] diff;
        diff = $signed({1'b0, seg_count[l][i], 1'b0}) - $signed({2'b00, s2_ones[i]});
        plane_term[l][i] = ACC_W'(diff) <<< s2_plane;
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_plane_term <= plane_term;
  end

  // Accumulate
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < SEGS; i++) begin
        if (s3_plane_mode) begin
          addend[l][i] = s3_plane_term[l][i];
        end else if (i == 0) begin
          addend[l][i] = ACC_W'($signed(bin_total[l])) <<< 1;
        end else begin
          addend[l][i] = '0;
        end
        acc_next[l][i] = s3_ctl.first ? addend[l][i] : acc_q[l][i] + addend[l][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      acc_q <= acc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || layer.flush) begin
      pixel_open <= 1'b0;
    end else if (s3_valid) begin
      pixel_open <= !s3_ctl.last;
    end
  end

  // Emit a pixel, or start a tile of SEGS pixels
  always_ff @(posedge clk) begin
    if (!rst_n || layer.flush) begin
      out_valid <= 1'b0;
      emit_left <= '0;
    end else if (s3_valid && s3_ctl.last) begin
      out_valid <= 1'b1;
      emit_left <= s3_plane_mode ? EMIT_W'(SEGS - 1) : '0;
    end else if (emit_left != '0) begin
      out_valid <= 1'b1;
      emit_left <= emit_left - 1'b1;
    end else begin
      out_valid <= 1'b0;
    end
  end

  // Hold the finished tile while the next one accumulates
  always_ff @(posedge clk) begin
    if (s3_valid && s3_ctl.last) begin
      emit_group_last <= s3_ctl.tag.group_last;
      emit_layer_last <= s3_ctl.tag.layer_last;
      out_tag <= s3_ctl.tag;
      for (int l = 0; l < LANES; l++) begin
        out_sum[l] <= acc_next[l][0];
        for (int i = 0; i < SEGS - 1; i++) begin
          hold[i][l] <= acc_next[l][i+1];
        end
      end
      if (s3_plane_mode && SEGS > 1) begin
        out_tag.group_last <= 1'b0;
        out_tag.layer_last <= 1'b0;
      end
    end else if (emit_left != '0) begin
      out_tag.ox <= out_tag.ox + 1'b1;
      out_tag.group_last <= (emit_left == EMIT_W'(1)) && emit_group_last;
      out_tag.layer_last <= (emit_left == EMIT_W'(1)) && emit_layer_last;
      out_sum <= hold[0];
      for (int i = 0; i < SEGS - 2; i++) begin
        hold[i] <= hold[i+1];
      end
    end
  end

  assign sum.valid = out_valid;
  assign sum.tag = out_tag;
  assign sum.sum = out_sum;

  assign layer.array_idle = !(vec.valid || s1_valid || s2_valid || s3_valid || pixel_open ||
                              out_valid || (emit_left != '0));
endmodule
