// Transform unit harness

module sqb_enc_tq_tb
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CHROMA_OFFSET_W-1:0] chroma_qp_offset,
    input logic in_valid,
    output logic in_ready,
    input logic [2:0] in_kind,
    input logic [4:0] in_block,
    input logic in_last,
    input logic [QP_W-1:0] in_qp,
    input logic [16*9-1:0] in_residual,
    input logic [16*SAMPLE_W-1:0] in_pred,
    output logic lvl_valid,
    output logic [COEF_ROW_W-1:0] lvl_row,
    output logic [COEF_W-1:0] lvl_data,
    output logic [COUNT_W-1:0] lvl_count,
    output logic rec_valid,
    output logic [4:0] rec_block,
    output logic [16*SAMPLE_W-1:0] rec_data,
    output logic rec_last
);
  sqb_enc_frame_if frame ();
  sqb_enc_tq_if tq ();

  // Drive the frame settings
  always_comb begin
    frame.cfg = '0;
    frame.cfg.chroma_qp_offset = chroma_qp_offset;
  end
  assign frame.start = 1'b0;
  assign frame.running = 1'b1;
  assign frame.stop = 1'b0;

  // Drive the block port
  assign tq.in_valid = in_valid;
  assign tq.in_kind = tq_kind_e'(in_kind);
  assign tq.in_block = in_block;
  assign tq.in_last = in_last;
  assign tq.in_qp = in_qp;
  assign tq.in_residual = in_residual;
  assign tq.in_pred = in_pred;
  assign in_ready = tq.in_ready;

  // Bring out the results
  assign lvl_valid = tq.lvl_valid;
  assign lvl_row = tq.lvl_row;
  assign lvl_data = tq.lvl_data;
  assign lvl_count = tq.lvl_count;
  assign rec_valid = tq.rec_valid;
  assign rec_block = tq.rec_block;
  assign rec_data = tq.rec_data;
  assign rec_last = tq.rec_last;

  sqb_enc_tq u_tq (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .tq   (tq)
  );
endmodule
