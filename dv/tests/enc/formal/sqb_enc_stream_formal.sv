// Stream writer proof harness

module sqb_enc_stream_formal
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input frame_cfg_t cfg,
    input logic start,
    input logic stop,

    // Codes from the coder
    input logic bits_valid,
    input bits_op_e bits_op,
    input logic [CODE_W-1:0] bits_code,
    input logic [CODE_LEN_W-1:0] bits_length,
    input logic [MB_ADDR_W-1:0] bits_first_mb,
    input logic bits_mb_end,

    // Beats to the write DMA
    input logic beat_ready
);
  localparam int unsigned BUFFER_BEATS = 4;

  sqb_enc_frame_if frame ();
  sqb_enc_bits_if bits ();
  sqb_enc_out_if out ();
  sqb_enc_stat_if stat ();

  logic booted = 1'b0;
  frame_cfg_t held_cfg;
  logic held_stop;

  // Drive the free inputs
  assign frame.cfg = cfg;
  assign frame.start = start;
  assign frame.stop = stop;
  assign frame.running = 1'b1;
  assign bits.valid = bits_valid;
  assign bits.op = bits_op;
  assign bits.code = bits_code;
  assign bits.length = bits_length;
  assign bits.first_mb = bits_first_mb;
  assign bits.mb_end = bits_mb_end;
  assign out.beat_ready = beat_ready;

  sqb_enc_stream #(
      .BUFFER_BEATS(BUFFER_BEATS)
  ) u_stream (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .bits (bits),
      .out  (out),
      .stat (stat)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end

  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end

  // Hold the settings through a frame, and the codes within their length and size
  always_ff @(posedge clk) begin
    held_cfg  <= cfg;
    held_stop <= rst_n && stop;
  end

  always_comb begin
    if (booted && !start) begin
      a_cfg_held : assume (cfg == held_cfg);
      a_stop_held : assume (!held_stop || stop);
    end
    a_code_length : assume (bits_length <= CODE_LEN_W'(CODE_W));
    a_frame_num_width : assume ((cfg.log2_max_frame_num >= 5'd4) && (cfg.log2_max_frame_num <= 5'd16));
    a_out_size : assume (cfg.out_size != '0);
  end

  // Check the unit
  sqb_enc_stream_prop u_prop (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .out_size    (cfg.out_size),
      .byte_valid  (u_stream.ep_out_take && !u_stream.ep_flush),
      .byte_data   (u_stream.ep_out_byte),
      .byte_raw    (u_stream.ep_raw),
      .ep_valid    (u_stream.ep_valid),
      .ep_raw      (u_stream.ep_raw),
      .ep_flush    (u_stream.ep_flush),
      .ep_byte     (u_stream.ep_byte),
      .ep_zeros    (u_stream.ep_zeros),
      .buffer_push (u_stream.fifo_in_valid && u_stream.fifo_in_ready),
      .buffer_strb (u_stream.push_strb),
      .fill        (u_stream.fill),
      .stream_bytes(stat.stream_bytes),
      .overflow    (out.overflow),
      .at_limit    (u_stream.at_limit),
      .last_room   (u_stream.last_room),
      .discard     (u_stream.discard)
  );
endmodule
