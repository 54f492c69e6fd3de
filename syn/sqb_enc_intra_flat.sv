// Encoder intra prediction with flat ports (written by syn/enc_flat.py)

module sqb_enc_intra_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frame interface
    input frame_cfg_t frame_cfg,
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // intra interface
    input logic intra_mb_start,
    input mb_pos_t intra_pos,
    output logic intra_nb_valid,
    output nb_info_t intra_nb_a,
    output nb_info_t intra_nb_b,
    output nb_info_t intra_nb_c,
    output nb_info_t intra_nb_d,
    input logic intra_req_valid,
    output logic intra_req_ready,
    input pred_kind_e intra_req_kind,
    input logic [3:0] intra_req_mode,
    input logic [3:0] intra_req_block,
    output logic intra_pred_valid,
    output logic [3:0] intra_pred_row,
    output logic [AXI_DW-1:0] intra_pred_data,
    output logic intra_pred_avail,
    output logic intra_pred_last,
    input logic intra_blk_valid,
    input logic [3:0] intra_blk_index,
    input logic [AXI_DW-1:0] intra_blk_data,
    input logic intra_commit_valid,
    input mb_kind_e intra_commit_kind,
    input mv_t intra_commit_mv,
    input logic [15:0][3:0] intra_commit_modes,

    // rec interface
    input logic rec_wr_valid,
    input logic rec_wr_chroma,
    input logic [3:0] rec_wr_row,
    input logic [MB_COL_W-1:0] rec_wr_mx,
    input logic [AXI_DW-1:0] rec_wr_data,
    input logic rec_commit
);

  // Bundles of the unit
  sqb_enc_frame_if frame ();
  sqb_enc_intra_if intra ();
  sqb_enc_rec_if rec ();

  // Drive the inputs at the edge
  assign frame.cfg = frame_cfg;
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;
  assign intra.mb_start = intra_mb_start;
  assign intra.pos = intra_pos;
  assign intra.req_valid = intra_req_valid;
  assign intra.req_kind = intra_req_kind;
  assign intra.req_mode = intra_req_mode;
  assign intra.req_block = intra_req_block;
  assign intra.blk_valid = intra_blk_valid;
  assign intra.blk_index = intra_blk_index;
  assign intra.blk_data = intra_blk_data;
  assign intra.commit_valid = intra_commit_valid;
  assign intra.commit_kind = intra_commit_kind;
  assign intra.commit_mv = intra_commit_mv;
  assign intra.commit_modes = intra_commit_modes;
  assign rec.wr_valid = rec_wr_valid;
  assign rec.wr_chroma = rec_wr_chroma;
  assign rec.wr_row = rec_wr_row;
  assign rec.wr_mx = rec_wr_mx;
  assign rec.wr_data = rec_wr_data;
  assign rec.commit = rec_commit;

  sqb_enc_intra u_intra (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .intra(intra),
      .rec  (rec)
  );

  // Return the outputs at the edge
  assign intra_nb_valid = intra.nb_valid;
  assign intra_nb_a = intra.nb_a;
  assign intra_nb_b = intra.nb_b;
  assign intra_nb_c = intra.nb_c;
  assign intra_nb_d = intra.nb_d;
  assign intra_req_ready = intra.req_ready;
  assign intra_pred_valid = intra.pred_valid;
  assign intra_pred_row = intra.pred_row;
  assign intra_pred_data = intra.pred_data;
  assign intra_pred_avail = intra.pred_avail;
  assign intra_pred_last = intra.pred_last;
endmodule
