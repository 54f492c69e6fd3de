// Entropy coder and stream writer harness

module sqb_enc_entropy_tb
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] frame_type,
    input logic [QP_W-1:0] frame_qp,
    input logic [DIM_W-1:0] frame_width,
    input logic [15:0] frame_num,
    input logic [4:0] log2_max_frame_num,
    input logic [15:0] idr_pic_id,
    input logic [7:0] pps_id,
    input logic [AXI_AW-1:0] out_size,
    input logic frame_start,
    input logic frame_stop,
    input logic wr_valid,
    input logic [COEF_ROW_W-1:0] wr_row,
    input logic [COEF_W-1:0] wr_data,
    input logic commit,
    output logic space,
    output logic taken,
    output logic taken_last,
    output logic [$clog2(STREAM_BEATS+1)-1:0] out_level,
    output logic beat_valid,
    input logic beat_ready,
    output logic [AXI_DW-1:0] beat_data,
    output logic [AXI_STRBW-1:0] beat_strb,
    output logic beat_last,
    output logic overflow,
    output logic flushed,
    output logic [AXI_AW-1:0] stream_bytes,
    output logic wait_stream
);
  sqb_enc_frame_if frame ();
  sqb_enc_coef_if coef ();
  sqb_enc_bits_if bits ();
  sqb_enc_out_if out ();
  sqb_enc_stat_if stat ();

  // Drive the frame settings
  always_comb begin
    frame.cfg = '0;
    frame.cfg.frame_type = frame_type_e'(frame_type);
    frame.cfg.qp = frame_qp;
    frame.cfg.width = frame_width;
    frame.cfg.frame_num = frame_num;
    frame.cfg.log2_max_frame_num = log2_max_frame_num;
    frame.cfg.idr_pic_id = idr_pic_id;
    frame.cfg.pps_id = pps_id;
    frame.cfg.out_size = out_size;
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

  // Take the beats
  assign out_level = out.level;
  assign beat_valid = out.beat_valid;
  assign out.beat_ready = beat_ready;
  assign beat_data = out.beat_data;
  assign beat_strb = out.beat_strb;
  assign beat_last = out.beat_last;
  assign overflow = out.overflow;
  assign flushed = out.flushed;
  assign stream_bytes = stat.stream_bytes;
  assign wait_stream = stat.wait_stream;

  sqb_enc_cavlc u_cavlc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .coef (coef),
      .bits (bits),
      .stat (stat)
  );

  sqb_enc_stream u_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .bits (bits),
      .out  (out),
      .stat (stat)
  );
endmodule
