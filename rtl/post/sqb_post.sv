// Post-processing

module sqb_post
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_layer_if.post layer,
    sqb_ctrl_if.post ctrl,
    sqb_sum_if.post sum,
    sqb_wload_if.unit tload,
    sqb_tbl_rd_if.client thr_rd,
    sqb_dst_if.post dst,
    sqb_dma_wr_if.client cand_wr
);
  localparam int unsigned SCORE_LANES = (LANES < 16) ? LANES : 16;
  localparam int unsigned SCORE_W = 16;
  localparam int unsigned PAYLOAD_W = (LANES > SCORE_LANES * SCORE_W) ? LANES : SCORE_LANES * SCORE_W;
  localparam int unsigned CREDIT_W = $clog2(POST_CREDITS + 1) + 1;

  logic score_mode;
  logic thresh_valid;
  logic [DIM_W-1:0] thresh_x;
  logic [DIM_W-1:0] thresh_y;
  logic [GRP_W-1:0] thresh_group;
  logic thresh_drop;
  logic thresh_cand;
  logic [LANES-1:0] thresh_bits;
  logic [SCORE_LANES-1:0][SCORE_W-1:0] thresh_scores;
  logic thresh_busy;

  logic pool_in_valid;
  logic pool_valid;
  logic [DIM_W-1:0] pool_x;
  logic [DIM_W-1:0] pool_y;
  logic [GRP_W-1:0] pool_group;
  logic [LANES-1:0] pool_bits;
  logic pool_absorbed;

  logic pack_valid;
  logic [DIM_W-1:0] pack_x;
  logic [DIM_W-1:0] pack_y;
  logic [GRP_W-1:0] pack_group;
  logic [PAYLOAD_W-1:0] pack_payload;
  logic pack_cand;
  logic pack_retired;
  logic pack_busy;

  logic cand_valid;
  logic cand_ready;
  logic [DIM_W-1:0] cand_x;
  logic [DIM_W-1:0] cand_y;
  logic [SCORE_LANES*SCORE_W-1:0] cand_scores;
  logic cand_busy;

  logic dropped;
  logic [CREDIT_W-1:0] credits_owed;

  // Copy the layer's mode
  // The layer config changes only while post-processing is idle, so the copy is current for
  // every pixel, and it keeps the config port out of the packer's address path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score_mode <= 1'b0;
    end else begin
      score_mode <= (layer.cfg.mode == MODE_SCORE);
    end
  end

  sqb_post_thresh u_thresh (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (layer.flush),
      .score_mode (score_mode),
      .cand_enable(layer.cfg.cand),
      .cout       (layer.cfg.cout),
      .conv_w     (layer.cfg.conv_w),
      .cand_thresh(ctrl.cand_thresh),
      .sum        (sum),
      .tload      (tload),
      .thr_rd     (thr_rd),
      .out_valid  (thresh_valid),
      .out_x      (thresh_x),
      .out_y      (thresh_y),
      .out_group  (thresh_group),
      .out_drop   (thresh_drop),
      .out_cand   (thresh_cand),
      .out_bits   (thresh_bits),
      .out_scores (thresh_scores),
      .busy       (thresh_busy)
  );

  // Drop masked tile pixels
  assign dropped = thresh_valid && thresh_drop;
  assign pool_in_valid = thresh_valid && !thresh_drop && !score_mode;

  sqb_post_pool u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (layer.flush),
      .pool_enable(layer.cfg.pool),
      .out_w      (layer.cfg.out_w),
      .out_h      (layer.cfg.out_h),
      .in_valid   (pool_in_valid),
      .in_x       (thresh_x),
      .in_y       (thresh_y),
      .in_group   (thresh_group),
      .in_bits    (thresh_bits),
      .out_valid  (pool_valid),
      .out_x      (pool_x),
      .out_y      (pool_y),
      .out_group  (pool_group),
      .out_bits   (pool_bits),
      .absorbed   (pool_absorbed)
  );

  // Scores skip the pooling stage
  always_comb begin
    if (score_mode) begin
      pack_valid = thresh_valid && !thresh_drop;
      pack_x = thresh_x;
      pack_y = thresh_y;
      pack_group = thresh_group;
      pack_payload = PAYLOAD_W'(thresh_scores);
      pack_cand = thresh_cand;
    end else begin
      pack_valid = pool_valid;
      pack_x = pool_x;
      pack_y = pool_y;
      pack_group = pool_group;
      pack_payload = PAYLOAD_W'(pool_bits);
      pack_cand = 1'b0;
    end
  end

  sqb_post_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (layer.flush),
      .score_mode (score_mode),
      .dst_bank   (layer.cfg.dst),
      .gout       (layer.cfg.gout),
      .out_pitch  (layer.cfg.out_pitch),
      .in_valid   (pack_valid),
      .in_x       (pack_x),
      .in_y       (pack_y),
      .in_group   (pack_group),
      .in_payload (pack_payload),
      .in_cand    (pack_cand),
      .dst        (dst),
      .cand_valid (cand_valid),
      .cand_ready (cand_ready),
      .cand_x     (cand_x),
      .cand_y     (cand_y),
      .cand_scores(cand_scores),
      .retired    (pack_retired),
      .busy       (pack_busy)
  );

  sqb_cand u_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (layer.flush),
      .job_start   (layer.job_start),
      .frame_start (layer.job.frame_start),
      .cand_base   (layer.job.cand_base),
      .scale       (layer.job.scale),
      .cand_restore(layer.cand_restore),
      .frame_close (layer.frame_close),
      .cout        (layer.cfg.cout[7:0]),
      .in_valid    (cand_valid),
      .in_ready    (cand_ready),
      .in_x        (cand_x),
      .in_y        (cand_y),
      .in_scores   (cand_scores),
      .cand_wr     (cand_wr),
      .count       (layer.cand_count),
      .trunc       (layer.cand_trunc),
      .frame_open  (ctrl.frame_open),
      .busy        (cand_busy)
  );

  // Return one credit per cycle; retirements from three places can meet
  always_ff @(posedge clk) begin
    if (!rst_n || layer.flush) begin
      credits_owed <= '0;
    end else begin
      credits_owed <= credits_owed + CREDIT_W'(dropped) + CREDIT_W'(pool_absorbed) +
          CREDIT_W'(pack_retired) - CREDIT_W'(credits_owed != '0);
    end
  end

  assign layer.credit_ret = (credits_owed != '0);

  assign layer.post_idle = !(sum.valid || thresh_busy || pool_valid || pool_absorbed ||
                             pack_busy || cand_busy || (credits_owed != '0));
endmodule
