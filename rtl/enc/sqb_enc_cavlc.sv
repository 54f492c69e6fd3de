// Entropy coder

module sqb_enc_cavlc
  import sqb_enc_pkg::*;
  import sqb_enc_vlc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_enc_frame_if.unit frame,
    sqb_enc_coef_if.coder coef,
    sqb_enc_bits_if.coder bits,
    sqb_enc_stat_if.coder stat
);
  localparam int unsigned HALF_ROWS = 32;
  localparam int unsigned BUFFER_DEPTH = 2 * HALF_ROWS;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned PUSH_W = 3 + CODE_W + CODE_LEN_W + MB_ADDR_W + 1;
  localparam int unsigned PCM_WORDS = COEF_W / CODE_W;
  localparam int unsigned SKIP_RUN_W = MB_ADDR_W + 1;
  localparam int unsigned I16_TYPE_BASE = 1;
  localparam int unsigned PCM_TYPE = 25;
  localparam int unsigned P_INTRA_OFFSET = 5;

  typedef enum logic [4:0] {
    MB_IDLE,
    MB_HEADER,
    MB_SLICE,
    MB_SKIP_RUN,
    MB_TYPE,
    MB_PCM_ALIGN,
    MB_PCM_READ,
    MB_PCM_WORD,
    MB_I4_MODES,
    MB_CHROMA_MODE,
    MB_MVD_X,
    MB_MVD_Y,
    MB_CBP,
    MB_QP_DELTA,
    MB_RESIDUAL,
    MB_END_SKIP,
    MB_SLICE_END,
    MB_FRAME_END,
    MB_DONE
  } mb_state_e;

  // Output codes in stream order
  typedef struct packed {
    bits_op_e op;
    logic [CODE_W-1:0] code;
    logic [CODE_LEN_W-1:0] length;
    logic [MB_ADDR_W-1:0] first_mb;
    logic mb_end;
  } push_t;

  // What the order of elements depends on
  typedef struct packed {
    mb_kind_e kind;
    logic first;
    logic last;
  } mb_flags_t;

  mb_state_e state;
  mb_flags_t flags;
  mb_flags_t row_flags;
  coef_header_t header;
  coef_header_t row_header;
  logic is_p;
  logic [1:0] filled;
  logic write_half;
  logic read_half;
  logic buffer_read;
  logic [BUFFER_ADDR_W-1:0] buffer_read_addr;
  logic [COEF_W-1:0] buffer_data;
  logic drop;

  logic [MB_COL_W-1:0] mb_x;
  logic [MB_COL_W:0] mb_columns;
  logic [SKIP_RUN_W-1:0] skip_run;
  logic [QP_W-1:0] qp_pred;
  logic [3:0] i4_index;
  logic [3:0] pcm_row;
  logic [2:0] pcm_word;
  logic [3:0] cbp_luma;
  logic [1:0] cbp_chroma;

  push_t ctrl_push;
  logic ctrl_valid;
  logic push_valid;
  logic push_ready;
  push_t push_data;
  push_t out_data;
  logic out_valid;
  logic [1:0] out_count;
  logic advance;

  logic store_read;
  logic store_write;

  logic [STEPS-1:0] pending;
  logic [STEP_W-1:0] next_step;
  logic issue;
  logic issue_wait;
  logic [STEP_W-1:0] issue_step;
  logic issue_last;
  logic [1:0] issue_table;
  block_kind_e issue_kind;
  logic [15:0][LEVEL_W-1:0] issue_levels;

  logic block_in_ready;
  logic block_out_valid;
  logic block_out_ready;
  vlc_t block_code;
  logic block_out_last;

  assign is_p = (frame.cfg.frame_type == FRAME_P);
  assign row_header = buffer_data;
  assign mb_columns = (MB_COL_W + 1)'(frame.cfg.width >> 4);
  assign cbp_luma = header.cbp[3:0];
  assign cbp_chroma = header.cbp[5:4];

  // Coefficient buffer halves
  assign coef.space = rst_n && (filled != 2'd2);
  assign drop = (state == MB_IDLE) && frame.stop && (filled != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
      write_half <= 1'b0;
      read_half <= 1'b0;
    end else begin
      if (coef.commit) begin
        write_half <= !write_half;
      end
      if (coef.taken) begin
        read_half <= !read_half;
      end
      filled <= filled + 2'(coef.commit) - 2'(coef.taken);
    end
  end

  sqb_ram_2p #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH(COEF_W)
  ) u_buffer (
      .clk       (clk),
      .write     (coef.wr_valid),
      .write_addr({write_half, coef.wr_row}),
      .write_data(coef.wr_data),
      .read      (buffer_read),
      .read_addr (buffer_read_addr),
      .read_data (buffer_data)
  );

  // Read the header row and the counts above when a coded MB waits
  assign store_read  = (state == MB_IDLE) && (filled != '0) && !frame.stop;
  assign store_write = (state == MB_DONE) && advance;

  always_comb begin
    buffer_read = 1'b0;
    buffer_read_addr = {read_half, COEF_ROW_W'(COEF_ROW_HEADER)};
    if (store_read) begin
      buffer_read = 1'b1;
    end else if (state == MB_PCM_READ) begin
      buffer_read = 1'b1;
      buffer_read_addr = {read_half, COEF_ROW_W'(COEF_ROW_LUMA) + COEF_ROW_W'(pcm_row)};
    end else if (issue) begin
      buffer_read = 1'b1;
      if (next_step == STEP_W'(STEP_LUMA_DC)) begin
        buffer_read_addr = {read_half, COEF_ROW_W'(COEF_ROW_LUMA_DC)};
      end else if (next_step < STEP_W'(STEP_CB_DC)) begin
        buffer_read_addr = {read_half, COEF_ROW_W'(next_step)};
      end else if (next_step < STEP_W'(STEP_CHROMA_AC)) begin
        buffer_read_addr = {read_half, COEF_ROW_W'(COEF_ROW_CHROMA_DC)};
      end else begin
        buffer_read_addr = {read_half, COEF_ROW_W'(next_step - STEP_W'(1))};
      end
    end
  end

  // Pick the next coded block in the standard's order
  always_comb begin
    next_step = '0;
    for (int s = STEPS - 1; s >= 0; s--) begin
      if (pending[s]) begin
        next_step = STEP_W'(s);
      end
    end
  end

  assign issue = (pending != '0) && block_in_ready && !issue_wait && (state != MB_IDLE)
      && (state != MB_HEADER);

  // Mark the blocks that the coded block pattern sends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      issue_wait <= 1'b0;
    end else begin
      if (state == MB_HEADER) begin
        pending <= coded_steps(row_header.kind, row_header.cbp);
      end else if (issue) begin
        pending[next_step] <= 1'b0;
      end
      issue_wait <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_step <= next_step;
      issue_last <= ((pending & ~(STEPS'(1) << next_step)) == '0);
    end
  end

  function automatic logic [STEPS-1:0] coded_steps(mb_kind_e kind, logic [5:0] cbp);
    logic [STEPS-1:0] steps;
    steps = '0;
    if ((kind == KIND_I4X4) || (kind == KIND_I16) || (kind == KIND_INTER)) begin
      steps[STEP_LUMA_DC] = (kind == KIND_I16);
      for (int b = 0; b < 16; b++) begin
        steps[1+b] = (kind == KIND_I16) ? (cbp[3:0] != '0) : cbp[b/4];
      end
      steps[STEP_CB_DC] = (cbp[5:4] != '0);
      steps[STEP_CR_DC] = (cbp[5:4] != '0);
      for (int b = 0; b < 8; b++) begin
        steps[STEP_CHROMA_AC+b] = (cbp[5:4] == 2'd2);
      end
    end
    return steps;
  endfunction

  // Block kind and levels of the step whose row arrives now
  always_comb begin
    issue_levels = buffer_data;
    if (issue_step == STEP_W'(STEP_CR_DC)) begin
      issue_levels = buffer_data >> (4 * LEVEL_W);
    end
    if (issue_step < STEP_W'(STEP_CB_DC)) begin
      issue_kind = ((issue_step != STEP_W'(STEP_LUMA_DC)) && (header.kind == KIND_I16)) ? BLOCK_AC
          : BLOCK_LUMA;
    end else if (issue_step < STEP_W'(STEP_CHROMA_AC)) begin
      issue_kind = BLOCK_CHROMA_DC;
    end else begin
      issue_kind = BLOCK_AC;
    end
  end

  sqb_enc_cavlc_counts u_counts (
      .clk          (clk),
      .kind         (header.kind),
      .cbp          (header.cbp),
      .luma_counts  (header.luma_counts),
      .chroma_counts(header.chroma_counts),
      .avail_a      (header.avail_a),
      .avail_b      (header.avail_b),
      .mb_x         (mb_x),
      .store_read   (store_read),
      .store_write  (store_write),
      .above_load   (state == MB_HEADER),
      .step         (issue_step),
      .table_index  (issue_table)
  );

  sqb_enc_cavlc_block u_block (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_wait),
      .in_ready (block_in_ready),
      .in_levels(issue_levels),
      .in_kind  (issue_kind),
      .in_table (issue_table),
      .in_last  (issue_last),
      .out_valid(block_out_valid),
      .out_ready(block_out_ready),
      .out_code (block_code),
      .out_last (block_out_last)
  );

  // Form the code of the current header element
  always_comb begin
    logic [5:0] mb_type;
    logic signed [QP_W:0] delta;
    logic [CODE_W-1:0] pcm_code;
    vlc_t element;

    unique case (header.kind)
      KIND_I16: begin
        mb_type = 6'(I16_TYPE_BASE) + 6'(header.i16_mode) + 6'({cbp_chroma, 2'b00})
            + ((cbp_luma != '0) ? 6'd12 : 6'd0);
      end
      KIND_PCM: mb_type = 6'(PCM_TYPE);
      default:  mb_type = '0;
    endcase
    if (is_p && (header.kind != KIND_INTER)) begin
      mb_type = mb_type + 6'(P_INTRA_OFFSET);
    end

    delta = $signed({1'b0, header.qp}) - $signed({1'b0, qp_pred});
    if (delta > 7'sd25) begin
      delta = delta - 7'sd52;
    end else if (delta < -7'sd26) begin
      delta = delta + 7'sd52;
    end

    for (int b = 0; b < 4; b++) begin
      pcm_code[CODE_W-1-8*b-:8] = buffer_data[8*(4*int'(pcm_word)+b)+:8];
    end

    element = '0;
    ctrl_valid = 1'b0;
    ctrl_push = '{op: BITS_CODE, code: '0, length: '0, first_mb: header.addr, mb_end: 1'b0};
    unique case (state)
      MB_SLICE: begin
        ctrl_valid   = 1'b1;
        ctrl_push.op = BITS_SLICE_START;
      end
      MB_SKIP_RUN, MB_END_SKIP: begin
        ctrl_valid = 1'b1;
        element = ue_code(UE_W'(skip_run));
      end
      MB_TYPE: begin
        ctrl_valid = 1'b1;
        element = ue_code(UE_W'(mb_type));
      end
      MB_PCM_ALIGN: begin
        ctrl_valid   = 1'b1;
        ctrl_push.op = BITS_ALIGN;
      end
      MB_PCM_WORD: begin
        ctrl_valid = 1'b1;
        element.code = pcm_code;
        element.length = CODE_LEN_W'(CODE_W);
      end
      MB_I4_MODES: begin
        ctrl_valid = 1'b1;
        if (header.prev_i4_flag[i4_index]) begin
          element.code   = CODE_W'(1);
          element.length = CODE_LEN_W'(1);
        end else begin
          element.code   = CODE_W'(header.rem_i4_mode[i4_index]);
          element.length = CODE_LEN_W'(4);
        end
      end
      MB_CHROMA_MODE: begin
        ctrl_valid = 1'b1;
        element = ue_code(UE_W'(header.chroma_mode));
      end
      MB_MVD_X: begin
        ctrl_valid = 1'b1;
        element = se_code(UE_W'(header.mvd.x));
      end
      MB_MVD_Y: begin
        ctrl_valid = 1'b1;
        element = se_code(UE_W'(header.mvd.y));
      end
      MB_CBP: begin
        ctrl_valid = 1'b1;
        element = ue_code(UE_W'((header.kind == KIND_INTER) ? CBP_INTER_CODE[header.cbp]
            : CBP_INTRA_CODE[header.cbp]));
      end
      MB_QP_DELTA: begin
        ctrl_valid = 1'b1;
        element = se_code(UE_W'(delta));
      end
      MB_SLICE_END: begin
        ctrl_valid   = 1'b1;
        ctrl_push.op = BITS_SLICE_END;
      end
      MB_FRAME_END: begin
        ctrl_valid   = 1'b1;
        ctrl_push.op = BITS_FRAME_END;
      end
      MB_DONE: begin
        ctrl_valid = 1'b1;
        ctrl_push.mb_end = 1'b1;
      end
      default: ctrl_valid = 1'b0;
    endcase
    if (ctrl_push.op == BITS_CODE) begin
      ctrl_push.code   = element.code;
      ctrl_push.length = element.length;
    end
  end

  // Send header elements, then the block coder's codes
  assign block_out_ready = (state == MB_RESIDUAL) && push_ready;
  assign push_valid = (state == MB_RESIDUAL) ? block_out_valid : ctrl_valid;
  assign advance = ctrl_valid && push_ready;

  always_comb begin
    push_data = ctrl_push;
    if (state == MB_RESIDUAL) begin
      push_data.op = BITS_CODE;
      push_data.code = block_code.code;
      push_data.length = block_code.length;
      push_data.mb_end = 1'b0;
    end
  end

  sqb_fifo #(
      .WIDTH(PUSH_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_data),
      .out_valid(out_valid),
      .out_ready(bits.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign bits.valid = out_valid;
  assign bits.op = out_data.op;
  assign bits.code = out_data.code;
  assign bits.length = out_data.length;
  assign bits.first_mb = out_data.first_mb;
  assign bits.mb_end = out_data.mb_end;
  assign stat.wait_stream = out_valid && !bits.ready;

  logic unused_bits;
  assign unused_bits = ^{out_count, header.spare};

  // Release a half once its MB is sent, or at once while the frame stops
  assign coef.taken = ((state == MB_DONE) && advance) || drop;
  assign coef.taken_last = (state == MB_DONE) && advance && header.last_in_frame;

  // Step through the MB layer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= MB_IDLE;
      mb_x <= '0;
      skip_run <= '0;
      qp_pred <= '0;
      i4_index <= '0;
      pcm_row <= '0;
      pcm_word <= '0;
    end else begin
      if (frame.start) begin
        mb_x <= '0;
      end
      unique case (state)
        MB_IDLE: begin
          if (store_read) begin
            state <= MB_HEADER;
          end
        end
        MB_HEADER: begin
          header <= row_header;
          state  <= next_after_header(row_flags);
          if (row_header.first_in_slice) begin
            qp_pred  <= frame.cfg.qp;
            skip_run <= SKIP_RUN_W'(row_header.kind == KIND_SKIP);
          end else if (row_header.kind == KIND_SKIP) begin
            skip_run <= skip_run + SKIP_RUN_W'(1);
          end
        end
        MB_SLICE: begin
          if (advance) begin
            state <= after_slice_of(flags);
          end
        end
        MB_SKIP_RUN: begin
          if (advance) begin
            state <= MB_TYPE;
            skip_run <= '0;
          end
        end
        MB_TYPE: begin
          if (advance) begin
            i4_index <= '0;
            pcm_row  <= '0;
            unique case (header.kind)
              KIND_PCM:  state <= MB_PCM_ALIGN;
              KIND_I4X4: state <= MB_I4_MODES;
              KIND_I16:  state <= MB_CHROMA_MODE;
              default:   state <= MB_MVD_X;
            endcase
          end
        end
        MB_PCM_ALIGN: begin
          if (advance) begin
            state <= MB_PCM_READ;
          end
        end
        MB_PCM_READ: begin
          state <= MB_PCM_WORD;
          pcm_word <= '0;
        end
        MB_PCM_WORD: begin
          if (advance) begin
            pcm_word <= pcm_word + 3'd1;
            if (pcm_word == 3'(PCM_WORDS - 1)) begin
              pcm_row <= pcm_row + 4'd1;
              state   <= (pcm_row == 4'(PCM_ROWS - 1)) ? close_of(flags) : MB_PCM_READ;
            end
          end
        end
        MB_I4_MODES: begin
          if (advance) begin
            i4_index <= i4_index + 4'd1;
            if (i4_index == 4'd15) begin
              state <= MB_CHROMA_MODE;
            end
          end
        end
        MB_CHROMA_MODE: begin
          if (advance) begin
            state <= (header.kind == KIND_I16) ? MB_QP_DELTA : MB_CBP;
          end
        end
        MB_MVD_X: begin
          if (advance) begin
            state <= MB_MVD_Y;
          end
        end
        MB_MVD_Y: begin
          if (advance) begin
            state <= MB_CBP;
          end
        end
        MB_CBP: begin
          if (advance) begin
            state <= (header.cbp != '0) ? MB_QP_DELTA : close_of(flags);
          end
        end
        MB_QP_DELTA: begin
          if (advance) begin
            qp_pred <= header.qp;
            state   <= MB_RESIDUAL;
          end
        end
        MB_RESIDUAL: begin
          if (block_out_valid && block_out_ready && block_out_last) begin
            state <= close_of(flags);
          end
        end
        MB_END_SKIP: begin
          if (advance) begin
            state <= MB_SLICE_END;
          end
        end
        MB_SLICE_END: begin
          if (advance) begin
            state <= header.last_in_frame ? MB_FRAME_END : MB_DONE;
          end
        end
        MB_FRAME_END: begin
          if (advance) begin
            state <= MB_DONE;
          end
        end
        MB_DONE: begin
          if (advance) begin
            state <= MB_IDLE;
            mb_x <= ((MB_COL_W + 1)'(mb_x) + (MB_COL_W + 1)'(1) == mb_columns) ? '0
                : mb_x + MB_COL_W'(1);
          end
        end
        default: state <= MB_IDLE;
      endcase
    end
  end

  // First element after the header row
  function automatic mb_state_e next_after_header(mb_flags_t mb);
    if (mb.first) begin
      return MB_SLICE;
    end
    return after_slice_of(mb);
  endfunction

  function automatic mb_state_e after_slice_of(mb_flags_t mb);
    if (mb.kind == KIND_SKIP) begin
      return close_of(mb);
    end
    return is_p ? MB_SKIP_RUN : MB_TYPE;
  endfunction

  // Close the slice after its last MB, with the skips that trail
  function automatic mb_state_e close_of(mb_flags_t mb);
    logic [SKIP_RUN_W-1:0] run;
    if (mb.kind != KIND_SKIP) begin
      run = skip_run;
    end else if (mb.first) begin
      run = SKIP_RUN_W'(1);
    end else begin
      run = skip_run + SKIP_RUN_W'(1);
    end
    if (!mb.last) begin
      return MB_DONE;
    end
    return (is_p && (run != '0)) ? MB_END_SKIP : MB_SLICE_END;
  endfunction

  assign row_flags = '{
          kind: row_header.kind,
          first: row_header.first_in_slice,
          last: row_header.last_in_slice
      };
  assign flags = '{kind: header.kind, first: header.first_in_slice, last: header.last_in_slice};
endmodule
