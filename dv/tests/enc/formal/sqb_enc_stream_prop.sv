// Stream writer proof properties

module sqb_enc_stream_prop
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [AXI_AW-1:0] out_size,
    input logic byte_valid,
    input logic [7:0] byte_data,
    input logic byte_raw,
    input logic ep_valid,
    input logic ep_raw,
    input logic ep_flush,
    input logic [7:0] ep_byte,
    input logic [1:0] ep_zeros,
    input logic buffer_push,
    input logic [AXI_STRBW-1:0] buffer_strb,
    input logic [$clog2(BEAT_BYTES+1)-1:0] fill,
    input logic [AXI_AW-1:0] stream_bytes,
    input logic overflow,
    input logic at_limit,
    input logic [AXI_AW-1:0] last_room,
    input logic discard
);
  logic [AXI_AW-1:0] pushed_bytes;
  logic [7:0] last_byte;
  logic [7:0] second_byte;
  logic [7:0] third_byte;
  logic [1:0] payload_bytes;
  logic [1:0] trailing_zeros;
  logic escaped_seen;
  logic dropped;

  // Note a drop of the frame's bytes, which lasts until the next frame
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      dropped <= 1'b0;
    end else if (discard) begin
      dropped <= 1'b1;
    end
  end

  // Count the bytes handed to the buffer since the frame start
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      pushed_bytes <= '0;
    end else if (buffer_push) begin
      pushed_bytes <= pushed_bytes + AXI_AW'($countones(buffer_strb));
    end
  end

  // Keep the last three payload bytes after emulation prevention
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      payload_bytes <= '0;
      third_byte <= '0;
      second_byte <= '0;
      last_byte <= '0;
      escaped_seen <= 1'b0;
    end else if (byte_valid && byte_raw) begin
      payload_bytes <= '0;
    end else if (byte_valid) begin
      third_byte <= second_byte;
      second_byte <= last_byte;
      last_byte <= byte_data;
      if (payload_bytes != 2'd3) begin
        payload_bytes <= payload_bytes + 2'd1;
      end
      if ((payload_bytes >= 2'd2) && (last_byte == 8'h00) && (second_byte == 8'h00)
          && (byte_data == 8'h03)) begin
        escaped_seen <= 1'b1;
      end
    end
  end

  always_comb begin
    if ((payload_bytes >= 2'd2) && (last_byte == 8'h00) && (second_byte == 8'h00)) begin
      trailing_zeros = 2'd2;
    end else if ((payload_bytes >= 2'd1) && (last_byte == 8'h00)) begin
      trailing_zeros = 2'd1;
    end else begin
      trailing_zeros = 2'd0;
    end
  end

  // No start code emulation after a start code, and every 00 00 03 followed by 00 to 03
  always_ff @(posedge clk) begin
    if (rst_n && !start) begin
      p_no_start_code :
      assert (!(byte_valid && !byte_raw && (trailing_zeros == 2'd2) && (byte_data <= 8'h02)));
      p_prevention_needed :
      assert (!(byte_valid && !byte_raw && (payload_bytes == 2'd3) && (third_byte == 8'h00)
          && (second_byte == 8'h00) && (last_byte == 8'h03) && (byte_data > 8'h03)));
    end
  end

  // The zero count of the prevention stage follows the bytes it has sent, and no byte follows a
  // drop
  always_ff @(posedge clk) begin
    if (rst_n && !start) begin
      p_zeros_follow : assert (dropped || (ep_zeros == trailing_zeros));
      p_quiet_after_drop : assert (!(dropped && byte_valid));
      p_drop_lasts : assert (!dropped || discard);
      p_zeros_range : assert (ep_zeros <= 2'd2);
      p_escape_pending :
      assert (dropped || !((payload_bytes == 2'd3) && (third_byte == 8'h00) && (second_byte == 8'h00)
          && (last_byte == 8'h03)) || (ep_valid && !ep_raw && !ep_flush && (ep_byte <= 8'h03)));
      p_raw_is_data : assert (!(ep_valid && ep_raw && ep_flush));
    end
  end

  // The byte count equals the bytes written, and never passes OUT_SIZE
  always_ff @(posedge clk) begin
    if (rst_n && !start) begin
      p_byte_count : assert (stream_bytes == pushed_bytes + AXI_AW'(fill));
      p_fill : assert (fill <= 5'(BEAT_BYTES));
      p_within_size : assert (stream_bytes <= out_size);
      p_limit_flag : assert (at_limit == (stream_bytes == out_size));
      p_last_room : assert (last_room == out_size - AXI_AW'(1));
    end
  end

  // Reach an inserted prevention byte and an overflow
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_escape : cover (escaped_seen && byte_valid && !byte_raw && (byte_data <= 8'h03));
      c_overflow : cover (overflow && (stream_bytes != '0));
    end
  end
endmodule
