// Encoder transform unit with flat ports (written by syn/enc_flat.py)

module sqb_enc_tq_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frame interface
    input frame_cfg_t frame_cfg,
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // tq interface
    input logic tq_in_valid,
    output logic tq_in_ready,
    input tq_kind_e tq_in_kind,
    input logic [4:0] tq_in_block,
    input logic tq_in_last,
    input logic [QP_W-1:0] tq_in_qp,
    input logic [15:0][8:0] tq_in_residual,
    input logic [15:0][SAMPLE_W-1:0] tq_in_pred,
    output logic tq_lvl_valid,
    output logic [COEF_ROW_W-1:0] tq_lvl_row,
    output logic [COEF_W-1:0] tq_lvl_data,
    output logic [COUNT_W-1:0] tq_lvl_count,
    output logic tq_rec_valid,
    output logic [4:0] tq_rec_block,
    output logic [15:0][SAMPLE_W-1:0] tq_rec_data,
    output logic tq_rec_last
);

  // Bundles of the unit
  sqb_enc_frame_if frame ();
  sqb_enc_tq_if tq ();

  // Drive the inputs at the edge
  assign frame.cfg = frame_cfg;
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;
  assign tq.in_valid = tq_in_valid;
  assign tq.in_kind = tq_in_kind;
  assign tq.in_block = tq_in_block;
  assign tq.in_last = tq_in_last;
  assign tq.in_qp = tq_in_qp;
  assign tq.in_residual = tq_in_residual;
  assign tq.in_pred = tq_in_pred;

  sqb_enc_tq u_tq (
      .clk(clk),
      .rst_n(rst_n),
      .frame(frame),
      .tq(tq)
  );

  // Return the outputs at the edge
  assign tq_in_ready  = tq.in_ready;
  assign tq_lvl_valid = tq.lvl_valid;
  assign tq_lvl_row   = tq.lvl_row;
  assign tq_lvl_data  = tq.lvl_data;
  assign tq_lvl_count = tq.lvl_count;
  assign tq_rec_valid = tq.rec_valid;
  assign tq_rec_block = tq.rec_block;
  assign tq_rec_data  = tq.rec_data;
  assign tq_rec_last  = tq.rec_last;
endmodule
