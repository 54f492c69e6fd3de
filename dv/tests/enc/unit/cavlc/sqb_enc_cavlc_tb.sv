// Entropy coder harness

module sqb_enc_cavlc_tb
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] frame_type,
    input logic [QP_W-1:0] frame_qp,
    input logic [DIM_W-1:0] frame_width,
    input logic frame_start,
    input logic frame_stop,
    input logic wr_valid,
    input logic [COEF_ROW_W-1:0] wr_row,
    input logic [COEF_W-1:0] wr_data,
    input logic commit,
    output logic space,
    output logic taken,
    output logic taken_last,
    output logic bits_valid,
    input logic bits_ready,
    output logic [2:0] bits_op,
    output logic [CODE_W-1:0] bits_code,
    output logic [CODE_LEN_W-1:0] bits_length,
    output logic [MB_ADDR_W-1:0] bits_first_mb,
    output logic bits_mb_end,
    output logic wait_stream
);
  sqb_enc_frame_if frame ();
  sqb_enc_coef_if coef ();
  sqb_enc_bits_if bits ();
  sqb_enc_stat_if stat ();

  // Drive the frame settings
  always_comb begin
    frame.cfg = '0;
    frame.cfg.frame_type = frame_type_e'(frame_type);
    frame.cfg.qp = frame_qp;
    frame.cfg.width = frame_width;
  end
  assign frame.start = frame_start;
  assign frame.stop = frame_stop;
  assign frame.running = 1'b1;

  // Drive the coefficient buffer
  assign coef.wr_valid = wr_valid;
  assign coef.wr_row = wr_row;
  assign coef.wr_data = wr_data;
  assign coef.commit = commit;
  assign space = coef.space;
  assign taken = coef.taken;
  assign taken_last = coef.taken_last;

  // Take the codes
  assign bits.ready = bits_ready;
  assign bits_valid = bits.valid;
  assign bits_op = bits.op;
  assign bits_code = bits.code;
  assign bits_length = bits.length;
  assign bits_first_mb = bits.first_mb;
  assign bits_mb_end = bits.mb_end;
  assign wait_stream = stat.wait_stream;

  sqb_enc_cavlc u_cavlc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .coef (coef),
      .bits (bits),
      .stat (stat)
  );
endmodule
