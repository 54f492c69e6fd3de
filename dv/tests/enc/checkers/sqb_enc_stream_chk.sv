// Stream writer invariants

module sqb_enc_stream_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic [AXI_AW-1:0] out_size,
    input logic bits_valid,
    input logic bits_ready,
    input bits_op_e bits_op,
    input logic [CODE_W-1:0] bits_code,
    input logic [CODE_LEN_W-1:0] bits_length,
    input logic [MB_ADDR_W-1:0] bits_first_mb,
    input logic byte_valid,
    input logic [7:0] byte_data,
    input logic byte_raw,
    input logic byte_stored,
    input logic buffer_push,
    input logic [AXI_STRBW-1:0] buffer_strb,
    input logic [$clog2(BEAT_BYTES+1)-1:0] fill,
    input logic [AXI_AW-1:0] stream_bytes,
    input logic beat_valid,
    input logic beat_ready,
    input logic [AXI_DW-1:0] beat_data,
    input logic [AXI_STRBW-1:0] beat_strb,
    input logic beat_last,
    input logic overflow,
    input logic flushed,
    input logic discard,
    input logic header_idle
);
  logic [AXI_AW-1:0] pushed_bytes;
  logic [7:0] last_byte;
  logic [7:0] second_byte;
  logic [7:0] third_byte;
  logic [1:0] payload_bytes;
  logic frame_end_taken;

  // Count the bytes handed to the buffer since the frame start
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pushed_bytes <= '0;
      frame_end_taken <= 1'b0;
    end else begin
      if (buffer_push) begin
        pushed_bytes <= pushed_bytes + AXI_AW'($countones(buffer_strb));
      end
      if (bits_valid && bits_ready && (bits_op == BITS_FRAME_END)) begin
        frame_end_taken <= 1'b1;
      end
    end
  end

  // Keep the last three payload bytes after the emulation prevention stage
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      payload_bytes <= '0;
    end else if (byte_valid && byte_raw) begin
      payload_bytes <= '0;
    end else if (byte_valid) begin
      third_byte  <= second_byte;
      second_byte <= last_byte;
      last_byte   <= byte_data;
      if (payload_bytes != 2'd3) begin
        payload_bytes <= payload_bytes + 2'd1;
      end
    end
  end

  // Check the coder can always finish its MB once bytes are dropped
  a_drop_takes_codes :
  assert property (@(posedge clk) disable iff (!rst_n) discard && header_idle |-> bits_ready);

  // Check no start code emulation in a NAL payload, and no needless prevention byte
  a_no_start_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      byte_valid && !byte_raw && (payload_bytes >= 2'd2) && (last_byte == 8'h00)
      && (second_byte == 8'h00) |-> byte_data > 8'h02);

  a_prevention_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      byte_valid && !byte_raw && (payload_bytes == 2'd3) && (last_byte == 8'h03)
      && (second_byte == 8'h00) && (third_byte == 8'h00) |-> byte_data <= 8'h03);

  // Check the byte count equals the bytes written and never passes OUT_SIZE. The frame start is
  // an antecedent, not a disable condition: a disable condition is read after the clock edge's
  // updates, when the start pulse has ended but the sampled count is still the last frame's.
  a_byte_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start |-> stream_bytes == pushed_bytes + AXI_AW'(fill));

  a_within_size :
  assert property (@(posedge clk) disable iff (!rst_n) !start |-> stream_bytes <= out_size);

  a_stored_below_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start && byte_stored |-> stream_bytes < out_size);

  // Check beats are held until taken, with contiguous strobes
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_ready && !start |=>
      beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_strb
  ) && $stable(
      beat_last
  ));

  a_beat_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> (beat_strb != '0) && ((beat_strb & (beat_strb + AXI_STRBW'(1))) == '0)
      && (beat_last || (beat_strb == '1)));

  // Check the flush follows the frame end, and overflow and flush exclude each other
  a_flush_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) !start && flushed |-> frame_end_taken);

  a_flush_or_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(flushed && overflow));

  a_overflow_kept :
  assert property (@(posedge clk) disable iff (!rst_n) overflow && !start |=> overflow);

  logic unused_inputs;
  assign unused_inputs = ^{stop, bits_first_mb, bits_code, bits_length};
endmodule
