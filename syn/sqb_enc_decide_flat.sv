// Encoder mode decision with flat ports (written by syn/enc_flat.py)

module sqb_enc_decide_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frame interface
    input frame_cfg_t frame_cfg,
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // mb interface
    input logic mb_valid,
    output logic mb_ready,
    input mb_pos_t mb_pos,
    output logic mb_done,

    // src interface
    output logic src_rd_valid,
    output logic src_rd_chroma,
    output logic [3:0] src_rd_row,
    input logic [AXI_DW-1:0] src_rd_data,

    // side interface
    input logic side_valid,
    output logic side_ready,
    input side_rec_t side_rec,

    // mc interface
    output logic mc_cmd_valid,
    input logic mc_cmd_ready,
    output logic mc_cmd_chroma,
    output mv_t mc_cmd_mv,
    output logic [MB_COL_W-1:0] mc_cmd_mx,
    output logic [MB_ROW_W-1:0] mc_cmd_my,
    input logic mc_pred_valid,
    input logic [3:0] mc_pred_row,
    input logic [AXI_DW-1:0] mc_pred_data,
    input logic mc_pred_last,

    // intra interface
    output logic intra_mb_start,
    output mb_pos_t intra_pos,
    input logic intra_nb_valid,
    input nb_info_t intra_nb_a,
    input nb_info_t intra_nb_b,
    input nb_info_t intra_nb_c,
    input nb_info_t intra_nb_d,
    output logic intra_req_valid,
    input logic intra_req_ready,
    output pred_kind_e intra_req_kind,
    output logic [3:0] intra_req_mode,
    output logic [3:0] intra_req_block,
    input logic intra_pred_valid,
    input logic [3:0] intra_pred_row,
    input logic [AXI_DW-1:0] intra_pred_data,
    input logic intra_pred_avail,
    input logic intra_pred_last,
    output logic intra_blk_valid,
    output logic [3:0] intra_blk_index,
    output logic [AXI_DW-1:0] intra_blk_data,
    output logic intra_commit_valid,
    output mb_kind_e intra_commit_kind,
    output mv_t intra_commit_mv,
    output logic [15:0][3:0] intra_commit_modes,

    // tq interface
    output logic tq_in_valid,
    input logic tq_in_ready,
    output tq_kind_e tq_in_kind,
    output logic [4:0] tq_in_block,
    output logic tq_in_last,
    output logic [QP_W-1:0] tq_in_qp,
    output logic [15:0][8:0] tq_in_residual,
    output logic [15:0][SAMPLE_W-1:0] tq_in_pred,
    input logic tq_lvl_valid,
    input logic [COEF_ROW_W-1:0] tq_lvl_row,
    input logic [COEF_W-1:0] tq_lvl_data,
    input logic [COUNT_W-1:0] tq_lvl_count,
    input logic tq_rec_valid,
    input logic [4:0] tq_rec_block,
    input logic [15:0][SAMPLE_W-1:0] tq_rec_data,
    input logic tq_rec_last,

    // rec interface
    output logic rec_wr_valid,
    output logic rec_wr_chroma,
    output logic [3:0] rec_wr_row,
    output logic [MB_COL_W-1:0] rec_wr_mx,
    output logic [AXI_DW-1:0] rec_wr_data,
    output logic rec_commit,
    input logic rec_space,

    // coef interface
    output logic coef_wr_valid,
    output logic [COEF_ROW_W-1:0] coef_wr_row,
    output logic [COEF_W-1:0] coef_wr_data,
    output logic coef_commit,
    input logic coef_space,

    // stat interface
    output logic stat_mb_valid,
    output mb_kind_e stat_mb_kind,
    output logic [COST_W-1:0] stat_mb_cost,
    output logic stat_dropped
);

  // Bundles of the unit
  sqb_enc_frame_if frame ();
  sqb_enc_mb_if mb ();
  sqb_enc_src_if src ();
  sqb_enc_side_if side ();
  sqb_enc_mc_if mc ();
  sqb_enc_intra_if intra ();
  sqb_enc_tq_if tq ();
  sqb_enc_rec_if rec ();
  sqb_enc_coef_if coef ();
  sqb_enc_stat_if stat ();

  // Drive the inputs at the edge
  assign frame.cfg = frame_cfg;
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;
  assign mb.valid = mb_valid;
  assign mb.pos = mb_pos;
  assign src.rd_data = src_rd_data;
  assign side.valid = side_valid;
  assign side.rec = side_rec;
  assign mc.cmd_ready = mc_cmd_ready;
  assign mc.pred_valid = mc_pred_valid;
  assign mc.pred_row = mc_pred_row;
  assign mc.pred_data = mc_pred_data;
  assign mc.pred_last = mc_pred_last;
  assign intra.nb_valid = intra_nb_valid;
  assign intra.nb_a = intra_nb_a;
  assign intra.nb_b = intra_nb_b;
  assign intra.nb_c = intra_nb_c;
  assign intra.nb_d = intra_nb_d;
  assign intra.req_ready = intra_req_ready;
  assign intra.pred_valid = intra_pred_valid;
  assign intra.pred_row = intra_pred_row;
  assign intra.pred_data = intra_pred_data;
  assign intra.pred_avail = intra_pred_avail;
  assign intra.pred_last = intra_pred_last;
  assign tq.in_ready = tq_in_ready;
  assign tq.lvl_valid = tq_lvl_valid;
  assign tq.lvl_row = tq_lvl_row;
  assign tq.lvl_data = tq_lvl_data;
  assign tq.lvl_count = tq_lvl_count;
  assign tq.rec_valid = tq_rec_valid;
  assign tq.rec_block = tq_rec_block;
  assign tq.rec_data = tq_rec_data;
  assign tq.rec_last = tq_rec_last;
  assign rec.space = rec_space;
  assign coef.space = coef_space;

  sqb_enc_decide u_decide (
      .clk(clk),
      .rst_n(rst_n),
      .frame(frame),
      .mb(mb),
      .src(src),
      .side(side),
      .mc(mc),
      .intra(intra),
      .tq(tq),
      .rec(rec),
      .coef(coef),
      .stat(stat)
  );

  // Return the outputs at the edge
  assign mb_ready = mb.ready;
  assign mb_done = mb.done;
  assign src_rd_valid = src.rd_valid;
  assign src_rd_chroma = src.rd_chroma;
  assign src_rd_row = src.rd_row;
  assign side_ready = side.ready;
  assign mc_cmd_valid = mc.cmd_valid;
  assign mc_cmd_chroma = mc.cmd_chroma;
  assign mc_cmd_mv = mc.cmd_mv;
  assign mc_cmd_mx = mc.cmd_mx;
  assign mc_cmd_my = mc.cmd_my;
  assign intra_mb_start = intra.mb_start;
  assign intra_pos = intra.pos;
  assign intra_req_valid = intra.req_valid;
  assign intra_req_kind = intra.req_kind;
  assign intra_req_mode = intra.req_mode;
  assign intra_req_block = intra.req_block;
  assign intra_blk_valid = intra.blk_valid;
  assign intra_blk_index = intra.blk_index;
  assign intra_blk_data = intra.blk_data;
  assign intra_commit_valid = intra.commit_valid;
  assign intra_commit_kind = intra.commit_kind;
  assign intra_commit_mv = intra.commit_mv;
  assign intra_commit_modes = intra.commit_modes;
  assign tq_in_valid = tq.in_valid;
  assign tq_in_kind = tq.in_kind;
  assign tq_in_block = tq.in_block;
  assign tq_in_last = tq.in_last;
  assign tq_in_qp = tq.in_qp;
  assign tq_in_residual = tq.in_residual;
  assign tq_in_pred = tq.in_pred;
  assign rec_wr_valid = rec.wr_valid;
  assign rec_wr_chroma = rec.wr_chroma;
  assign rec_wr_row = rec.wr_row;
  assign rec_wr_mx = rec.wr_mx;
  assign rec_wr_data = rec.wr_data;
  assign rec_commit = rec.commit;
  assign coef_wr_valid = coef.wr_valid;
  assign coef_wr_row = coef.wr_row;
  assign coef_wr_data = coef.wr_data;
  assign coef_commit = coef.commit;
  assign stat_mb_valid = stat.mb_valid;
  assign stat_mb_kind = stat.mb_kind;
  assign stat_mb_cost = stat.mb_cost;
  assign stat_dropped = stat.dropped;
endmodule
