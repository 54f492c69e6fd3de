// Encoder entropy coder and stream writer with flat ports (written by syn/enc_flat.py)

module sqb_enc_coder_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frame interface
    input frame_cfg_t frame_cfg,
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // coef interface
    input logic coef_wr_valid,
    input logic [COEF_ROW_W-1:0] coef_wr_row,
    input logic [COEF_W-1:0] coef_wr_data,
    input logic coef_commit,
    output logic coef_space,
    output logic coef_taken,
    output logic coef_taken_last,

    // stat interface
    output logic stat_wait_stream,
    output logic [AXI_AW-1:0] stat_stream_bytes,

    // out interface
    output logic [$clog2(STREAM_BEATS+1)-1:0] out_level,
    output logic out_final_beat,
    output logic out_beat_valid,
    input logic out_beat_ready,
    output logic [AXI_DW-1:0] out_beat_data,
    output logic [AXI_STRBW-1:0] out_beat_strb,
    output logic out_beat_last,
    output logic out_overflow,
    output logic out_flushed
);

  // Bundles of the unit
  sqb_enc_frame_if frame ();
  sqb_enc_coef_if coef ();
  sqb_enc_bits_if bits ();
  sqb_enc_stat_if stat ();
  sqb_enc_out_if out ();

  // Drive the inputs at the edge
  assign frame.cfg = frame_cfg;
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;
  assign coef.wr_valid = coef_wr_valid;
  assign coef.wr_row = coef_wr_row;
  assign coef.wr_data = coef_wr_data;
  assign coef.commit = coef_commit;
  assign out.beat_ready = out_beat_ready;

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

  // Return the outputs at the edge
  assign coef_space = coef.space;
  assign coef_taken = coef.taken;
  assign coef_taken_last = coef.taken_last;
  assign stat_wait_stream = stat.wait_stream;
  assign stat_stream_bytes = stat.stream_bytes;
  assign out_level = out.level;
  assign out_final_beat = out.final_beat;
  assign out_beat_valid = out.beat_valid;
  assign out_beat_data = out.beat_data;
  assign out_beat_strb = out.beat_strb;
  assign out_beat_last = out.beat_last;
  assign out_overflow = out.overflow;
  assign out_flushed = out.flushed;
endmodule
