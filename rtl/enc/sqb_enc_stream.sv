// Stream writer

module sqb_enc_stream
  import sqb_enc_pkg::*;
  import sqb_enc_vlc_pkg::*;
#(
    parameter int unsigned BUFFER_BEATS = STREAM_BEATS
) (
    input logic clk,
    input logic rst_n,
    sqb_enc_frame_if.unit frame,
    sqb_enc_bits_if.stream bits,
    sqb_enc_out_if.stream out,
    sqb_enc_stat_if.stream stat
);
  localparam int unsigned ACC_W = 64;
  localparam int unsigned ACC_BITS_W = 7;
  localparam int unsigned ACC_ROOM = ACC_W - CODE_W;
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned BUFFER_LEVEL_W = $clog2(BUFFER_BEATS + 1);
  localparam int unsigned OUT_LEVEL_W = $clog2(STREAM_BEATS + 1);
  localparam int unsigned RAW_BYTES = 5;
  localparam logic [31:0] START_CODE = 32'h0000_0001;
  localparam logic [7:0] NAL_IDR = 8'h65;
  localparam logic [7:0] NAL_SLICE = 8'h61;
  localparam logic [7:0] EMULATION_BYTE = 8'h03;
  localparam logic [5:0] SLICE_QP = 6'd26;

  // Slice header fields in stream order
  typedef enum logic [3:0] {
    HEAD_IDLE,
    HEAD_START_CODE,
    HEAD_NAL,
    HEAD_FIRST_MB,
    HEAD_SLICE_TYPE,
    HEAD_PPS,
    HEAD_FRAME_NUM,
    HEAD_IDR_ZEROS,
    HEAD_IDR_ID,
    HEAD_REF_FLAGS,
    HEAD_MARKING,
    HEAD_QP_DELTA,
    HEAD_DEBLOCK
  } head_state_e;

  // Codes into the packer
  typedef enum logic [1:0] {
    PACK_CODE,
    PACK_ALIGN,
    PACK_TRAIL,
    PACK_FLUSH
  } pack_kind_e;

  head_state_e head_state;
  logic [MB_ADDR_W-1:0] first_mb;
  logic is_idr;
  logic is_p;
  vlc_t head_code;
  vlc_t first_mb_code;
  vlc_t pps_code;
  vlc_t qp_code;
  logic [16:0] idr_number;
  logic [16:0] idr_number_next;
  logic [4:0] idr_top;

  logic discard;
  logic overflow;
  logic flushed;
  logic purging;

  logic pack_valid;
  logic pack_take;
  pack_kind_e pack_kind;
  vlc_t pack_code;
  logic [CODE_LEN_W-1:0] pack_length;
  logic [CODE_W-1:0] pack_value;

  logic [ACC_W-1:0] acc;
  logic [ACC_BITS_W-1:0] acc_bits;
  logic [ACC_BITS_W-1:0] acc_kept;
  logic [2:0] raw_left;
  logic flush_pending;
  logic pack_room;
  logic pack_byte_valid;
  logic pack_flush_valid;
  logic pack_pop;

  logic ep_valid;
  logic [7:0] ep_byte;
  logic ep_raw;
  logic ep_flush;
  logic [1:0] ep_zeros;
  logic ep_escape;
  logic ep_ready;
  logic ep_out_valid;
  logic [7:0] ep_out_byte;
  logic ep_out_take;

  logic [AXI_DW-1:0] beat;
  logic [LANE_W-1:0] fill;
  logic at_limit;
  logic [AXI_AW-1:0] written;
  logic [AXI_AW-1:0] last_room;
  logic beat_push;
  logic beat_push_last;
  logic asm_ready;
  logic byte_store;
  logic byte_refused;

  logic fifo_in_valid;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_out_ready;
  logic [AXI_DW+AXI_STRBW:0] fifo_in_data;
  logic [AXI_DW+AXI_STRBW:0] fifo_out_data;
  logic [BUFFER_LEVEL_W-1:0] fifo_count;
  logic [AXI_STRBW-1:0] push_strb;

  assign is_idr = (frame.cfg.frame_type == FRAME_IDR);
  assign is_p = (frame.cfg.frame_type == FRAME_P);

  // Drop codes and bytes after an abort, an error or an overflow, so the coder reaches its MB
  // boundary without room in the buffer
  assign discard = frame.stop || overflow;

  // Step through the slice header
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_state <= HEAD_IDLE;
      first_mb   <= '0;
    end else if (frame.start || discard) begin
      head_state <= HEAD_IDLE;
    end else begin
      unique case (head_state)
        HEAD_IDLE: begin
          if (bits.valid && bits.ready && (bits.op == BITS_SLICE_START)) begin
            head_state <= HEAD_START_CODE;
            first_mb   <= bits.first_mb;
          end
        end
        HEAD_START_CODE: if (pack_take) head_state <= HEAD_NAL;
        HEAD_NAL: if (pack_take) head_state <= HEAD_FIRST_MB;
        HEAD_FIRST_MB: if (pack_take) head_state <= HEAD_SLICE_TYPE;
        HEAD_SLICE_TYPE: if (pack_take) head_state <= HEAD_PPS;
        HEAD_PPS: if (pack_take) head_state <= HEAD_FRAME_NUM;
        HEAD_FRAME_NUM: begin
          if (pack_take) begin
            head_state <= is_idr ? HEAD_IDR_ZEROS : (is_p ? HEAD_REF_FLAGS : HEAD_MARKING);
          end
        end
        HEAD_IDR_ZEROS: if (pack_take) head_state <= HEAD_IDR_ID;
        HEAD_IDR_ID: if (pack_take) head_state <= HEAD_MARKING;
        HEAD_REF_FLAGS: if (pack_take) head_state <= HEAD_MARKING;
        HEAD_MARKING: if (pack_take) head_state <= HEAD_QP_DELTA;
        HEAD_QP_DELTA: if (pack_take) head_state <= HEAD_DEBLOCK;
        HEAD_DEBLOCK: if (pack_take) head_state <= HEAD_IDLE;
        default: head_state <= HEAD_IDLE;
      endcase
    end
  end

  // Form the field codes ahead from settings that hold through the frame. idr_pic_id can need
  // 33 bits, so its leading zeros go out as a code of their own.
  always_ff @(posedge clk) begin
    first_mb_code <= ue_code(UE_W'(first_mb));
    pps_code <= ue_code(UE_W'(frame.cfg.pps_id));
    qp_code <= se_code(UE_W'($signed({1'b0, frame.cfg.qp}) - $signed({1'b0, SLICE_QP})));
    idr_number <= {1'b0, frame.cfg.idr_pic_id} + 17'd1;
    idr_top <= '0;
    for (int b = 0; b < 17; b++) begin
      if (idr_number_next[b]) begin
        idr_top <= 5'(b);
      end
    end
  end
  assign idr_number_next = {1'b0, frame.cfg.idr_pic_id} + 17'd1;

  // Form the code of each header field
  always_comb begin
    head_code = '0;
    unique case (head_state)
      HEAD_START_CODE: begin
        head_code.code   = CODE_W'(START_CODE);
        head_code.length = CODE_LEN_W'(32);
      end
      HEAD_NAL: begin
        head_code.code   = CODE_W'(is_idr ? NAL_IDR : NAL_SLICE);
        head_code.length = CODE_LEN_W'(8);
      end
      HEAD_FIRST_MB: head_code = first_mb_code;
      HEAD_SLICE_TYPE: head_code = ue_code(is_p ? UE_W'(5) : UE_W'(7));
      HEAD_PPS: head_code = pps_code;
      HEAD_FRAME_NUM: begin
        head_code.code   = CODE_W'(frame.cfg.frame_num);
        head_code.length = CODE_LEN_W'(frame.cfg.log2_max_frame_num);
      end
      HEAD_IDR_ZEROS: head_code.length = CODE_LEN_W'(idr_top);
      HEAD_IDR_ID: begin
        head_code.code   = CODE_W'(idr_number);
        head_code.length = CODE_LEN_W'(idr_top) + CODE_LEN_W'(1);
      end
      HEAD_REF_FLAGS: head_code.length = CODE_LEN_W'(2);
      HEAD_MARKING: head_code.length = is_idr ? CODE_LEN_W'(2) : CODE_LEN_W'(1);
      HEAD_QP_DELTA: head_code = qp_code;
      HEAD_DEBLOCK: head_code = ue_code(UE_W'(1));
      default: head_code = '0;
    endcase
  end

  // Choose the packer input: the header first, then the coder's codes. The start code waits for
  // an empty accumulator, so the five bytes that skip emulation prevention are the next five out.
  always_comb begin
    pack_valid = 1'b0;
    pack_kind  = PACK_CODE;
    pack_code  = head_code;
    if (head_state == HEAD_START_CODE) begin
      pack_valid = (acc_bits == '0);
    end else if (head_state != HEAD_IDLE) begin
      pack_valid = 1'b1;
    end else if (bits.valid && !discard) begin
      pack_code.code   = bits.code;
      pack_code.length = bits.length;
      unique case (bits.op)
        BITS_CODE: pack_valid = 1'b1;
        BITS_ALIGN: begin
          pack_valid = 1'b1;
          pack_kind  = PACK_ALIGN;
        end
        BITS_SLICE_END: begin
          pack_valid = 1'b1;
          pack_kind  = PACK_TRAIL;
        end
        BITS_FRAME_END: begin
          pack_valid = 1'b1;
          pack_kind  = PACK_FLUSH;
        end
        default:   pack_valid = 1'b0;
      endcase
    end
  end

  // Take a code while the accumulator has room for the longest one, judged on registered state
  assign pack_room  = (acc_bits <= ACC_BITS_W'(ACC_ROOM)) && !flush_pending && !frame.start;
  assign pack_take  = pack_valid && pack_room && !discard;
  assign bits.ready = rst_n && (head_state == HEAD_IDLE) && (discard || pack_room);

  // Pad to the byte boundary: zero bits for alignment, a stop bit and zeros for trailing bits
  always_comb begin
    pack_length = pack_code.length;
    pack_value  = pack_code.code;
    unique case (pack_kind)
      PACK_ALIGN: begin
        pack_length = CODE_LEN_W'(3'(-acc_bits[2:0]));
        pack_value  = '0;
      end
      PACK_TRAIL: begin
        pack_length = CODE_LEN_W'(4'd8 - 4'(acc_bits[2:0]));
        pack_value  = CODE_W'(1) << (pack_length - CODE_LEN_W'(1));
      end
      PACK_FLUSH: begin
        pack_length = '0;
        pack_value  = '0;
      end
      default: begin
        pack_length = pack_code.length;
        pack_value  = pack_code.code;
      end
    endcase
  end

  // Hand the top byte on, then the flush mark once the bytes are out
  assign pack_byte_valid = (acc_bits >= ACC_BITS_W'(8));
  assign pack_flush_valid = flush_pending && (acc_bits == '0);
  assign pack_pop = (pack_byte_valid || pack_flush_valid) && ep_ready;
  assign acc_kept = acc_bits - ((pack_pop && pack_byte_valid) ? ACC_BITS_W'(8) : '0);

  // Shift bytes out at the top and codes in below the kept bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_bits <= '0;
      raw_left <= '0;
      flush_pending <= 1'b0;
    end else if (frame.start || discard) begin
      acc_bits <= '0;
      raw_left <= '0;
      flush_pending <= 1'b0;
    end else begin
      acc_bits <= acc_kept + (pack_take ? ACC_BITS_W'(pack_length) : '0);
      if (pack_take && (head_state == HEAD_START_CODE)) begin
        raw_left <= 3'(RAW_BYTES);
      end else if (pack_pop && pack_byte_valid && (raw_left != '0)) begin
        raw_left <= raw_left - 3'd1;
      end
      if (pack_take && (pack_kind == PACK_FLUSH)) begin
        flush_pending <= 1'b1;
      end else if (pack_pop && pack_flush_valid) begin
        flush_pending <= 1'b0;
      end
    end
  end

  // Clear the accumulator with its count, so the bits below the count are always zero
  always_ff @(posedge clk) begin
    logic [ ACC_W-1:0] shifted;
    logic [CODE_W-1:0] aligned;
    logic [ ACC_W-1:0] placed;
    shifted = (pack_pop && pack_byte_valid) ? {acc[ACC_W-9:0], 8'h00} : acc;
    aligned = pack_value << (CODE_LEN_W'(CODE_W) - pack_length);
    placed  = {aligned, 32'h0} >> acc_kept;
    if (!rst_n || frame.start || discard) begin
      acc <= '0;
    end else if (pack_take) begin
      acc <= shifted | placed;
    end else begin
      acc <= shifted;
    end
  end

  // Insert an emulation prevention byte after two zero bytes before any byte of 00 to 03
  assign ep_escape = ep_valid && !ep_raw && !ep_flush && (ep_zeros == 2'd2) && (ep_byte <= 8'h03);
  assign ep_out_valid = ep_valid;
  assign ep_out_byte = ep_escape ? EMULATION_BYTE : ep_byte;
  assign ep_out_take = ep_out_valid && asm_ready;
  assign ep_ready = !ep_valid || (ep_out_take && !ep_escape);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ep_valid <= 1'b0;
      ep_raw   <= 1'b0;
      ep_flush <= 1'b0;
      ep_zeros <= '0;
    end else if (frame.start || discard) begin
      ep_valid <= 1'b0;
      ep_raw   <= 1'b0;
      ep_flush <= 1'b0;
      ep_zeros <= '0;
    end else begin
      if (ep_ready) begin
        ep_valid <= pack_pop;
        ep_raw   <= pack_byte_valid && (raw_left != '0);
        ep_flush <= !pack_byte_valid;
      end
      if (ep_out_take && !ep_flush) begin
        if (ep_escape || ep_raw || (ep_out_byte != 8'h00)) begin
          ep_zeros <= '0;
        end else if (ep_zeros != 2'd2) begin
          ep_zeros <= ep_zeros + 2'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ep_ready) begin
      ep_byte <= acc[ACC_W-1-:8];
    end
  end

  // Refuse every byte from OUT_SIZE on, and send the bytes before it as the last beat. The limit
  // flag is registered from the count one byte ahead, to keep the compare off the ready chain.
  always_ff @(posedge clk) begin
    last_room <= frame.cfg.out_size - AXI_AW'(1);
  end
  assign byte_store   = ep_out_take && !ep_flush && !at_limit;
  assign byte_refused = ep_out_take && !ep_flush && at_limit;

  // Hold a full beat until the next byte or the flush, which tells whether it is the last
  always_comb begin
    beat_push = 1'b0;
    beat_push_last = 1'b0;
    if (ep_out_valid && ep_flush) begin
      beat_push = (fill != '0);
      beat_push_last = 1'b1;
    end else if (ep_out_valid && at_limit) begin
      beat_push = (fill != '0);
      beat_push_last = 1'b1;
    end else if (ep_out_valid) begin
      beat_push = (fill == LANE_W'(BEAT_BYTES));
    end
  end
  assign asm_ready = !purging && !frame.start && (!beat_push || fifo_in_ready);

  always_comb begin
    push_strb = '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      push_strb[lane] = (LANE_W'(lane) < fill);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      written <= '0;
      at_limit <= 1'b0;
      overflow <= 1'b0;
      flushed <= 1'b0;
    end else if (frame.start) begin
      fill <= '0;
      written <= '0;
      at_limit <= 1'b0;
      overflow <= 1'b0;
      flushed <= 1'b0;
    end else if (ep_out_take) begin
      if (byte_store) begin
        fill <= beat_push ? LANE_W'(1) : fill + LANE_W'(1);
        written <= written + AXI_AW'(1);
        at_limit <= (written == last_room);
      end else begin
        fill <= '0;
      end
      if (byte_refused) begin
        overflow <= 1'b1;
      end
      // A frame end that reaches the packer after an overflow does not flush the stream
      if (ep_flush && !overflow) begin
        flushed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (byte_store) begin
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if ((beat_push && (lane == 0)) || (!beat_push && (LANE_W'(lane) == fill))) begin
          beat[lane*8+:8] <= ep_out_byte;
        end
      end
    end
  end

  // Stream buffer
  assign fifo_in_valid = ep_out_take && beat_push;
  assign fifo_in_data  = {beat_push_last, push_strb, beat};

  sqb_ram_fifo #(
      .WIDTH(AXI_DW + AXI_STRBW + 1),
      .DEPTH(BUFFER_BEATS)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // Empty the buffer of a stopped frame's beats before the next frame's first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      purging <= 1'b0;
    end else if (frame.start) begin
      purging <= (fifo_count != '0);
    end else if (purging && (fifo_count == '0)) begin
      purging <= 1'b0;
    end
  end

  assign fifo_out_ready = purging || out.beat_ready;
  assign out.beat_valid = fifo_out_valid && !purging;
  assign out.beat_data = fifo_out_data[AXI_DW-1:0];
  assign out.beat_strb = fifo_out_data[AXI_DW+:AXI_STRBW];
  assign out.beat_last = fifo_out_data[AXI_DW+AXI_STRBW];
  assign out.level = purging ? '0 : OUT_LEVEL_W'(fifo_count);
  assign out.overflow = overflow;
  // The last beat is in the buffer once the stream is flushed or has reached OUT_SIZE
  assign out.final_beat = flushed || overflow;

  // The frame's stream is handed over once its last beat has left the buffer
  assign out.flushed = flushed && (fifo_count == '0) && !fifo_in_valid;
  assign stat.stream_bytes = written;
endmodule
