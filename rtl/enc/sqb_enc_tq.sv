// Transform and reconstruction

module sqb_enc_tq
  import sqb_enc_pkg::*;
  import sqb_enc_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_enc_frame_if.unit frame,
    sqb_enc_tq_if.tq tq
);
  localparam int unsigned LUMA = 0;
  localparam int unsigned CHROMA = 1;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned GROUP_COUNT_W = 5;
  localparam int unsigned HOLD_W = $bits(tag_t) + 15 * LVL_W;
  localparam logic signed [QP_W+1:0] QP_INDEX_MIN = 0;
  localparam logic signed [QP_W+1:0] QP_INDEX_MAX = 51;
  localparam int unsigned DC_LUMA_SHIFT = 6;
  localparam int unsigned DC_CHROMA_SHIFT = 5;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned REC_ROUND = 32;
  localparam int unsigned REC_SHIFT = 6;
  localparam logic signed [INV_W-1:0] SAMPLE_MAX = 255;
  localparam int unsigned SCALE_ROWS = NORM_W + 1;
  localparam int unsigned SCALE_LEVELS = 3;
  localparam int unsigned SCALE_OFFSET = 4;

  // Input acceptance
  logic ready_q;
  logic in_group_valid;
  logic in_group;
  logic accept;
  logic [GROUPS-1:0] closed;
  logic [GROUPS-1:0] inject_pending;
  logic [GROUPS-1:0] pending_next;
  logic take_luma_dc;
  logic take_chroma_dc;
  logic take_port;
  logic [GROUP_COUNT_W-1:0] luma_count;
  logic [GROUP_COUNT_W-1:0] chroma_count;
  logic closes_luma;
  logic closes_chroma;
  logic signed [QP_W+1:0] qp_sum;
  logic [QP_W-1:0] qp_index;
  logic [QP_W-1:0] qp_effective;
  logic in_chroma;
  logic in_intra;

  // Input register
  logic input_valid;
  core_mode_e input_mode;
  logic input_hadamard;
  logic signed [15:0][FWD_W-1:0] input_data;
  tag_t input_tag;
  logic [QP_W-1:0] input_qp;
  tag_t input_tag_full;

  // DC groups
  logic signed [15:0][FWD_W-1:0] luma_dc;
  logic signed [CHROMA_BLOCKS-1:0][FWD_W-1:0] chroma_dc;
  logic [GROUPS-1:0][QDIV_W-1:0] group_qp_div;
  logic [GROUPS-1:0][QREM_W-1:0] group_qp_rem;
  logic [GROUPS-1:0] group_intra;
  logic [GROUPS-1:0] dc_ready;
  logic signed [15:0][DEQ_W-1:0] luma_dc_value;
  logic signed [CHROMA_BLOCKS-1:0][DEQ_W-1:0] chroma_dc_value;
  logic inject;
  logic inject_group;
  logic signed [15:0][FWD_W-1:0] chroma_dc_block;

  // Forward transform and quantizer outputs
  logic fwd_valid;
  logic signed [15:0][FWD_W-1:0] fwd_data;
  tag_t fwd_tag;
  logic fwd_group;
  logic quant_valid;
  logic quant_live;
  scale_t quant_scale;
  logic signed [15:0][LVL_W-1:0] quant_level;
  tag_t quant_tag;

  // Held AC blocks
  logic hold_push;
  logic hold_in_ready;
  logic [HOLD_W-1:0] hold_in;
  logic hold_valid;
  logic fifo_valid;
  logic fifo_pop;
  logic [HOLD_W-1:0] fifo_out;
  logic hold_pop;
  logic [HOLD_W-1:0] hold_out;
  tag_t fifo_tag;
  tag_t hold_tag;
  scale_t hold_scale;
  logic signed [15:0][LVL_W-1:0] hold_level;
  logic hold_group;
  logic [$clog2(HOLD_DEPTH + 1)-1:0] hold_count;

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  /* verilator lint_on UNUSEDSIGNAL */

  // Inverse path
  logic live;
  logic replay;
  logic deq_in_valid;
  logic signed [DEQ_W-1:0] hold_dc;
  logic signed [15:0][LVL_W-1:0] deq_in_level;
  scale_t deq_in_scale;
  tag_t deq_in_tag;
  logic deq_valid;
  core_mode_e deq_mode;
  logic signed [15:0][INV_W-1:0] deq_coef;
  tag_t deq_tag;
  logic inv_valid;
  logic signed [15:0][INV_W-1:0] inv_data;
  tag_t inv_tag;

  // DC scaling
  logic scale_valid;
  logic scale_group;
  logic [SHIFT_W-1:0] scale_shift_left;
  logic [SHIFT_W-1:0] scale_shift_right;
  logic [15:0][SCALE_W-1:0] scale_sum;
  logic [15:0][SCALE_W-1:0] scale_carry;
  logic [15:0][SCALE_W-1:0] scale_sum_next;
  logic [15:0][SCALE_W-1:0] scale_carry_next;
  logic [NORM_W-1:0] dc_norm;
  logic [SHIFT_W-1:0] shift_left_next;
  logic [SHIFT_W-1:0] shift_right_next;
  logic [SCALE_W-1:0] addend_next;
  logic round_valid;
  logic round_group;
  logic [SHIFT_W-1:0] round_shift_left;
  logic [SHIFT_W-1:0] round_shift_right;
  logic signed [15:0][SCALE_W-1:0] round_sum;

  // Outputs
  logic [15:0][SAMPLE_W-1:0] rec_next;
  logic [COEF_W-1:0] lvl_data_next;
  logic [COUNT_W-1:0] lvl_count_next;
  logic [COEF_ROW_W-1:0] lvl_row_next;

  // Multiply a DC coefficient by its level scale times 16 and add the rounding term, as a sum
  // and a carry word through 3:2 compressors. The carry-propagate add is left to the next stage,
  // because a variable multiply with its add misses the clock.
  function automatic logic [1:0][SCALE_W-1:0] scale_multiply(
      logic [SCALE_W-1:0] value, logic [NORM_W-1:0] multiplier, logic [SCALE_W-1:0] addend);
    logic [SCALE_ROWS-1:0][SCALE_W-1:0] rows;
    logic [SCALE_ROWS-1:0][SCALE_W-1:0] next_rows;
    int count;
    int next_count;
    for (int bit_index = 0; bit_index < NORM_W; bit_index++) begin
      rows[bit_index] = multiplier[bit_index] ? (value << (bit_index + SCALE_OFFSET)) : '0;
    end
    rows[NORM_W] = addend;
    count = SCALE_ROWS;
    for (int level = 0; level < SCALE_LEVELS; level++) begin
      next_rows  = '0;
      next_count = 0;
      for (int row = 0; row < SCALE_ROWS; row++) begin
        if ((row % 3 == 0) && (row + 2 < count)) begin
          next_rows[next_count] = rows[row] ^ rows[row+1] ^ rows[row+2];
          next_rows[next_count+1] = ((rows[row] & rows[row+1]) | (rows[row] & rows[row+2]) |
                                     (rows[row+1] & rows[row+2])) << 1;
          next_count = next_count + 2;
        end else if ((row >= count - count % 3) && (row < count)) begin
          next_rows[next_count] = rows[row];
          next_count = next_count + 1;
        end
      end
      rows  = next_rows;
      count = next_count;
    end
    return {rows[1], rows[0]};
  endfunction

  // Sort the incoming block into its DC group
  assign in_group_valid = (tq.in_kind == TQ_I16_LUMA) || (tq.in_kind == TQ_INTRA_CHROMA) ||
      (tq.in_kind == TQ_INTER_CHROMA);
  assign in_group = (tq.in_kind == TQ_I16_LUMA) ? 1'(LUMA) : 1'(CHROMA);
  assign in_chroma = (tq.in_kind == TQ_INTRA_CHROMA) || (tq.in_kind == TQ_INTER_CHROMA);
  assign in_intra = (tq.in_kind == TQ_I4) || (tq.in_kind == TQ_I16_LUMA) ||
      (tq.in_kind == TQ_INTRA_CHROMA);

  // Hold a block back while its group waits for an earlier pass, or while a DC block enters
  assign tq.in_ready = ready_q && !(|inject_pending) && !(in_group_valid && closed[in_group]);
  assign accept = tq.in_valid && tq.in_ready;
  assign closes_luma = accept && in_group_valid && (in_group == 1'(LUMA)) &&
      (luma_count == GROUP_COUNT_W'(LUMA_BLOCKS - 1));
  assign closes_chroma = accept && in_group_valid && (in_group == 1'(CHROMA)) &&
      (chroma_count == GROUP_COUNT_W'(CHROMA_BLOCKS - 1));

  // Map chroma QP through the clipped index
  assign qp_sum = $signed({2'b00, tq.in_qp}) + (QP_W + 2)'(frame.cfg.chroma_qp_offset);
  always_comb begin
    if (qp_sum < QP_INDEX_MIN) qp_index = QP_W'(QP_INDEX_MIN);
    else if (qp_sum > QP_INDEX_MAX) qp_index = QP_W'(QP_INDEX_MAX);
    else qp_index = QP_W'(qp_sum);
    qp_effective = in_chroma ? CHROMA_QP[qp_index] : tq.in_qp;
  end

  // Count group blocks and close a group at its last block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      luma_count <= '0;
      chroma_count <= '0;
      closed <= '0;
    end else begin
      ready_q <= 1'b1;
      if (accept && in_group_valid && (in_group == 1'(LUMA))) begin
        luma_count <= closes_luma ? '0 : luma_count + 1'b1;
      end
      if (accept && in_group_valid && (in_group == 1'(CHROMA))) begin
        chroma_count <= closes_chroma ? '0 : chroma_count + 1'b1;
      end
      for (int group = 0; group < GROUPS; group++) begin
        if (hold_pop && hold_tag.closes_group && (hold_group == 1'(group))) closed[group] <= 1'b0;
      end
      if (closes_luma) closed[LUMA] <= 1'b1;
      if (closes_chroma) closed[CHROMA] <= 1'b1;
    end
  end

  // Pick a DC block ahead of the input, luma first
  assign inject = take_luma_dc || take_chroma_dc;
  assign inject_group = take_luma_dc ? 1'(LUMA) : 1'(CHROMA);

  // Take the chroma DC 2x2 transform on the way in
  always_comb begin
    chroma_dc_block = '0;
    for (int component = 0; component < 2; component++) begin
      chroma_dc_block[4*component] = chroma_dc[4*component] + chroma_dc[4*component+1] +
          chroma_dc[4*component+2] + chroma_dc[4*component+3];
      chroma_dc_block[4*component+1] = chroma_dc[4*component] - chroma_dc[4*component+1] +
          chroma_dc[4*component+2] - chroma_dc[4*component+3];
      chroma_dc_block[4*component+2] = chroma_dc[4*component] + chroma_dc[4*component+1] -
          chroma_dc[4*component+2] - chroma_dc[4*component+3];
      chroma_dc_block[4*component+3] = chroma_dc[4*component] - chroma_dc[4*component+1] -
          chroma_dc[4*component+2] + chroma_dc[4*component+3];
    end
  end

  // Load the input register from the port or with a DC block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid <= 1'b0;
    end else begin
      input_valid <= accept || inject;
    end
  end

  // Load the data as an AND-OR of one-hot sources, whose selects are decoded a cycle early, so
  // that no chain of wide multiplexers follows the pending flags
  always_ff @(posedge clk) begin
    for (int position = 0; position < 16; position++) begin
      input_data[position] <= ({FWD_W{take_luma_dc}} & luma_dc[position])
          | ({FWD_W{take_chroma_dc}} & chroma_dc_block[position])
          | ({FWD_W{take_port}} & FWD_W'($signed(tq.in_residual[position])));
    end
  end

  always_ff @(posedge clk) begin
    if (inject) begin
      input_mode <= (inject_group == 1'(LUMA)) ? CORE_HADAMARD : CORE_BYPASS;
      input_hadamard <= (inject_group == 1'(LUMA));
      input_qp <= '0;
      input_tag <= '0;
      input_tag.shape <= (inject_group == 1'(LUMA)) ? SHAPE_LUMA_DC : SHAPE_CHROMA_DC;
      input_tag.intra <= group_intra[inject_group];
      input_tag.qp_div <= group_qp_div[inject_group];
      input_tag.qp_rem <= group_qp_rem[inject_group];
    end else begin
      input_mode <= CORE_TRANSFORM;
      input_hadamard <= 1'b0;
      input_qp <= qp_effective;
      input_tag.shape <= in_group_valid ? SHAPE_AC : SHAPE_BLOCK;
      input_tag.intra <= in_intra;
      input_tag.block <= tq.in_block;
      input_tag.last <= tq.in_last;
      input_tag.closes_group <= closes_luma || closes_chroma;
      input_tag.qp_div <= '0;
      input_tag.qp_rem <= '0;
      input_tag.pred <= tq.in_pred;
    end
  end

  // Split QP into QP / 6 and QP % 6 unless a DC block brings its own
  always_comb begin
    input_tag_full = input_tag;
    if ((input_tag.shape == SHAPE_BLOCK) || (input_tag.shape == SHAPE_AC)) begin
      input_tag_full.qp_div = QP_DIV[input_qp];
      input_tag_full.qp_rem = QP_REM[input_qp];
    end
  end

  sqb_enc_tq_fwd u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (input_valid),
      .in_mode    (input_mode),
      .in_hadamard(input_hadamard),
      .in_data    (input_data),
      .in_tag     (input_tag_full),
      .out_valid  (fwd_valid),
      .out_data   (fwd_data),
      .out_tag    (fwd_tag)
  );

  // Collect the DC coefficients of each group
  assign fwd_group = (fwd_tag.block >= BLOCK_W'(FIRST_CHROMA_BLOCK)) ? 1'(CHROMA) : 1'(LUMA);

  always_ff @(posedge clk) begin
    if (fwd_valid && (fwd_tag.shape == SHAPE_AC)) begin
      if (fwd_group == 1'(LUMA)) begin
        luma_dc[luma_dc_index(fwd_tag.block[3:0])] <= fwd_data[0];
      end else begin
        chroma_dc[3'(fwd_tag.block-BLOCK_W'(FIRST_CHROMA_BLOCK))] <= fwd_data[0];
      end
      if (fwd_tag.closes_group) begin
        group_qp_div[fwd_group] <= fwd_tag.qp_div;
        group_qp_rem[fwd_group] <= fwd_tag.qp_rem;
        group_intra[fwd_group]  <= fwd_tag.intra;
      end
    end
  end

  // Request the DC block once the group's last coefficient is in
  always_comb begin
    pending_next = inject_pending;
    for (int group = 0; group < GROUPS; group++) begin
      if (inject && (inject_group == 1'(group))) pending_next[group] = 1'b0;
    end
    if (fwd_valid && (fwd_tag.shape == SHAPE_AC) && fwd_tag.closes_group) begin
      pending_next[fwd_group] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_pending <= '0;
      take_luma_dc <= 1'b0;
      take_chroma_dc <= 1'b0;
      take_port <= 1'b1;
    end else begin
      inject_pending <= pending_next;
      take_luma_dc <= pending_next[LUMA];
      take_chroma_dc <= pending_next[CHROMA] && !pending_next[LUMA];
      take_port <= (pending_next == '0);
    end
  end

  sqb_enc_tq_quant u_quant (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwd_valid),
      .in_data  (fwd_data),
      .in_tag   (fwd_tag),
      .out_valid(quant_valid),
      .out_live (quant_live),
      .out_scale(quant_scale),
      .out_level(quant_level),
      .out_tag  (quant_tag)
  );

  // Order levels by scan and count them
  always_comb begin
    lvl_data_next  = '0;
    lvl_count_next = '0;
    for (int position = 0; position < 16; position++) begin
      lvl_count_next = lvl_count_next + COUNT_W'(quant_level[position] != '0);
    end
    for (int scan = 0; scan < 16; scan++) begin
      logic signed [LVL_W-1:0] level;
      level = (quant_tag.shape == SHAPE_CHROMA_DC) ? quant_level[scan] : quant_level[ZIGZAG[scan]];
      lvl_data_next[LEVEL_W*scan+:LEVEL_W] = LEVEL_W'($signed(level));
    end
  end

  // Name the coefficient buffer row
  always_comb begin
    case (quant_tag.shape)
      SHAPE_LUMA_DC:   lvl_row_next = COEF_ROW_W'(COEF_ROW_LUMA_DC);
      SHAPE_CHROMA_DC: lvl_row_next = COEF_ROW_W'(COEF_ROW_CHROMA_DC);
      default: begin
        if (quant_tag.block < BLOCK_W'(FIRST_CHROMA_BLOCK)) begin
          lvl_row_next = COEF_ROW_W'(COEF_ROW_LUMA) + COEF_ROW_W'(quant_tag.block);
        end else begin
          lvl_row_next = COEF_ROW_W'(COEF_ROW_CB) + COEF_ROW_W'(quant_tag.block) -
              COEF_ROW_W'(FIRST_CHROMA_BLOCK);
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tq.lvl_valid <= 1'b0;
    end else begin
      tq.lvl_valid <= quant_valid;
    end
  end

  always_ff @(posedge clk) begin
    tq.lvl_row   <= lvl_row_next;
    tq.lvl_data  <= lvl_data_next;
    tq.lvl_count <= lvl_count_next;
  end

  // Hold AC blocks until their DC values are known
  assign hold_push = quant_valid && (quant_tag.shape == SHAPE_AC);
  assign hold_in   = {quant_tag, quant_level[15:1]};

  sqb_ram_fifo #(
      .WIDTH (HOLD_W),
      .DEPTH (HOLD_DEPTH),
      .BYPASS(1'b1)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_push),
      .in_ready (hold_in_ready),
      .in_data  (hold_in),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .count    (hold_count)
  );

  // Stage the head of the hold FIFO in a register, so that the dequantizer starts at a flop
  assign fifo_pop = fifo_valid && (!hold_valid || hold_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (fifo_pop) begin
      hold_valid <= 1'b1;
    end else if (hold_pop) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      hold_out   <= fifo_out;
      hold_scale <= NORM[fifo_tag.qp_rem];
    end
  end

  assign fifo_tag = tag_t'(fifo_out[HOLD_W-1-:$bits(tag_t)]);

  always_comb begin
    hold_tag   = tag_t'(hold_out[HOLD_W-1-:$bits(tag_t)]);
    hold_level = {hold_out[15*LVL_W-1:0], LVL_W'(0)};
    hold_group = (hold_tag.block >= BLOCK_W'(FIRST_CHROMA_BLOCK)) ? 1'(CHROMA) : 1'(LUMA);
  end

  // Give live blocks the inverse path first and replay held blocks in the gaps
  assign live = quant_live;
  assign replay = !live && hold_valid && dc_ready[hold_group];
  assign hold_pop = replay;
  assign deq_in_valid = live || replay;

  // Look up the DC value of the held block
  always_comb begin
    if (hold_group == 1'(LUMA)) begin
      hold_dc = luma_dc_value[luma_dc_index(hold_tag.block[3:0])];
    end else begin
      hold_dc = chroma_dc_value[3'(hold_tag.block-BLOCK_W'(FIRST_CHROMA_BLOCK))];
    end
  end

  // Choose the candidate ahead of the dequantizer, whose multiply starts a stage of its own
  assign deq_in_level = live ? quant_level : hold_level;
  assign deq_in_scale = live ? quant_scale : hold_scale;
  assign deq_in_tag   = live ? quant_tag : hold_tag;

  sqb_enc_tq_deq u_deq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (deq_in_valid),
      .in_level (deq_in_level),
      .in_dc    (hold_dc),
      .in_scale (deq_in_scale),
      .in_tag   (deq_in_tag),
      .out_valid(deq_valid),
      .out_mode (deq_mode),
      .out_data (deq_coef),
      .out_tag  (deq_tag)
  );

  sqb_enc_tq_inv u_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (deq_valid),
      .in_mode  (deq_mode),
      .in_data  (deq_coef),
      .in_tag   (deq_tag),
      .out_valid(inv_valid),
      .out_data (inv_data),
      .out_tag  (inv_tag)
  );

  // Round, add the prediction and clip
  always_comb begin
    for (int position = 0; position < 16; position++) begin
      logic signed [INV_W-1:0] residual;
      logic signed [INV_W-1:0] sample;
      residual = ($signed(inv_data[position]) + $signed(INV_W'(REC_ROUND))) >>> REC_SHIFT;
      sample   = residual + INV_W'(inv_tag.pred[position]);
      if (sample < 0) rec_next[position] = '0;
      else if (sample > SAMPLE_MAX) rec_next[position] = SAMPLE_W'(SAMPLE_MAX);
      else rec_next[position] = SAMPLE_W'(sample);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tq.rec_valid <= 1'b0;
    end else begin
      tq.rec_valid <= inv_valid && ((inv_tag.shape == SHAPE_BLOCK) || (inv_tag.shape == SHAPE_AC));
    end
  end

  always_ff @(posedge clk) begin
    tq.rec_block <= inv_tag.block;
    tq.rec_data  <= rec_next;
    tq.rec_last  <= inv_tag.last;
  end

  // Multiply the DC block by its level scale and set up its rounding and shifts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
      round_valid <= 1'b0;
    end else begin
      scale_valid <= inv_valid && ((inv_tag.shape == SHAPE_LUMA_DC) ||
          (inv_tag.shape == SHAPE_CHROMA_DC));
      round_valid <= scale_valid;
    end
  end

  always_comb begin
    shift_left_next = '0;
    shift_right_next = '0;
    addend_next = '0;
    if (inv_tag.shape == SHAPE_LUMA_DC) begin
      if (inv_tag.qp_div >= QDIV_W'(DC_LUMA_SHIFT)) begin
        shift_left_next = SHIFT_W'(inv_tag.qp_div - QDIV_W'(DC_LUMA_SHIFT));
      end else begin
        shift_right_next = SHIFT_W'(QDIV_W'(DC_LUMA_SHIFT) - inv_tag.qp_div);
        addend_next = SCALE_W'(1) << (QDIV_W'(DC_LUMA_SHIFT - 1) - inv_tag.qp_div);
      end
    end else if (inv_tag.qp_div >= QDIV_W'(DC_CHROMA_SHIFT)) begin
      shift_left_next = SHIFT_W'(inv_tag.qp_div - QDIV_W'(DC_CHROMA_SHIFT));
    end else begin
      shift_right_next = SHIFT_W'(QDIV_W'(DC_CHROMA_SHIFT) - inv_tag.qp_div);
    end
  end

  // Reduce the DC block's partial products and its rounding term to a sum and a carry word
  assign dc_norm = NORM[inv_tag.qp_rem][0];

  always_comb begin
    for (int position = 0; position < 16; position++) begin
      {scale_carry_next[position], scale_sum_next[position]} =
          scale_multiply(SCALE_W'($signed(inv_data[position])), dc_norm, addend_next);
    end
  end

  always_ff @(posedge clk) begin
    scale_group <= (inv_tag.shape == SHAPE_LUMA_DC) ? 1'(LUMA) : 1'(CHROMA);
    scale_shift_left <= shift_left_next;
    scale_shift_right <= shift_right_next;
    scale_sum <= scale_sum_next;
    scale_carry <= scale_carry_next;
  end

  // Add the carry word
  always_ff @(posedge clk) begin
    round_group <= scale_group;
    round_shift_left <= scale_shift_left;
    round_shift_right <= scale_shift_right;
    for (int position = 0; position < 16; position++) begin
      round_sum[position] <= scale_sum[position] + scale_carry[position];
    end
  end

  // Shift into DC values
  always_ff @(posedge clk) begin
    for (int position = 0; position < 16; position++) begin
      logic signed [DEQ_W-1:0] value;
      value = DEQ_W'(($signed(round_sum[position]) <<< round_shift_left) >>> round_shift_right);
      if (round_valid && (round_group == 1'(LUMA))) luma_dc_value[position] <= value;
      if (round_valid && (round_group == 1'(CHROMA)) && (position < CHROMA_BLOCKS)) begin
        chroma_dc_value[position] <= value;
      end
    end
  end

  // Leave the FIFO's ready and count unread. A closed group takes no blocks, so the FIFO never
  // fills, and the checker asserts it. Of the FIFO's head tag only the QP remainder is read here,
  // because the hold register carries the whole tag.
  assign unused_state = ^{hold_in_ready, hold_count, fifo_tag, inv_tag.intra, inv_tag.closes_group};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc_ready <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        if (hold_pop && hold_tag.closes_group && (hold_group == 1'(group))) dc_ready[group] <= 1'b0;
      end
      if (round_valid) dc_ready[round_group] <= 1'b1;
    end
  end
endmodule
