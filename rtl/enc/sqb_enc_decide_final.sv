// Encoder final pass of mode decision

module sqb_enc_decide_final
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // The pass runs while active and returns to idle at finish; clear starts a macroblock's counts
    input  logic active,
    input  logic finish,
    input  logic clear,
    output logic done,

    // Winner
    input logic inter_win,
    input logic i16_win,
    input logic i4_win,

    // Source macroblock
    input logic [  MB_SIZE-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_luma,
    input logic [MB_SIZE/2-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_chroma,

    // Predictions of an inter winner
    output logic mc_valid,
    output logic mc_chroma,
    input logic mc_ready,
    input logic mc_pred_valid,
    input logic [3:0] mc_pred_row,
    input logic [AXI_DW-1:0] mc_pred_data,
    input logic mc_pred_last,

    // Predictions of an intra winner
    output logic intra_luma,
    output logic intra_chroma,
    input logic intra_ready,
    input logic intra_pred_valid,
    input logic [3:0] intra_pred_row,
    input logic [AXI_DW-1:0] intra_pred_data,
    input logic intra_pred_last,

    // Transform unit
    output logic tq_valid,
    input logic tq_ready,
    output tq_kind_e tq_kind,
    output logic [4:0] tq_block,
    output logic tq_last,
    output logic [15:0][8:0] tq_residual,
    output logic [15:0][SAMPLE_W-1:0] tq_pred,
    input logic lvl_valid,
    input logic [COEF_ROW_W-1:0] lvl_row,
    input logic [COEF_W-1:0] lvl_data,
    input logic [COUNT_W-1:0] lvl_count,
    input logic rec_valid,
    input logic [4:0] rec_block,
    input logic [15:0][SAMPLE_W-1:0] rec_data,
    input logic rec_last,

    // Reconstruction, counts and bit bound of the macroblock
    output logic [MB_SIZE-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] rec_luma,
    output logic [MB_SIZE/2-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] rec_chroma,
    output logic [15:0][COUNT_W-1:0] luma_counts,
    output logic [7:0][COUNT_W-1:0] chroma_counts,
    output logic [COUNT_W-1:0] luma_dc_count,
    output logic [COUNT_W-1:0] chroma_dc_count,
    output logic [15:0] bound_final
);
  typedef enum logic [2:0] {
    FINAL_IDLE,
    FINAL_PREDICT,
    FINAL_LUMA,
    FINAL_CHROMA,
    FINAL_WAIT,
    FINAL_DONE
  } final_state_e;

  final_state_e final_state;
  logic [MB_SIZE-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] pred_luma;
  logic [MB_SIZE/2-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] pred_chroma;
  logic luma_pred_done;
  logic chroma_pred_done;
  logic luma_requested;
  logic chroma_requested;
  logic [4:0] send_block;
  logic luma_sent;
  logic chroma_sent;
  logic rec_luma_last;
  logic rec_chroma_last;
  logic unused_win;

  // Position of a 4x4 block in luma4x4BlkIdx order
  function automatic logic [1:0] block_x(logic [3:0] index);
    logic unused_bits;
    unused_bits = ^{index[3], index[1]};
    return {index[2], index[0]};
  endfunction

  function automatic logic [1:0] block_y(logic [3:0] index);
    logic unused_bits;
    unused_bits = ^{index[2], index[0]};
    return {index[3], index[1]};
  endfunction

  assign unused_win = i16_win;
  assign done = (final_state == FINAL_DONE);

  // Requests: the luma prediction, then the chroma prediction, of the winner
  assign mc_valid = (final_state == FINAL_PREDICT) && inter_win &&
      (!luma_requested || !chroma_requested);
  assign mc_chroma = luma_requested;
  assign intra_luma = (final_state == FINAL_PREDICT) && i16_win && !luma_requested;
  assign intra_chroma = (final_state == FINAL_PREDICT) && !inter_win && !chroma_requested &&
      (luma_requested || i4_win);

  // Final pass: the winner's predictions, then its blocks through the transform
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      final_state <= FINAL_IDLE;
      luma_requested <= 1'b0;
      chroma_requested <= 1'b0;
      luma_pred_done <= 1'b0;
      chroma_pred_done <= 1'b0;
      send_block <= '0;
      luma_sent <= 1'b0;
      chroma_sent <= 1'b0;
      rec_luma_last <= 1'b0;
      rec_chroma_last <= 1'b0;
    end else begin
      case (final_state)
        FINAL_IDLE: begin
          if (active) begin
            final_state <= FINAL_PREDICT;
            luma_requested <= i4_win;
            chroma_requested <= 1'b0;
            luma_pred_done <= i4_win;
            chroma_pred_done <= 1'b0;
            luma_sent <= i4_win;
            chroma_sent <= 1'b0;
            rec_luma_last <= i4_win;
            rec_chroma_last <= 1'b0;
            send_block <= i4_win ? 5'd16 : 5'd0;
          end
        end
        FINAL_PREDICT: begin
          if ((mc_valid && mc_ready) || ((intra_luma || intra_chroma) && intra_ready)) begin
            if (!luma_requested) begin
              luma_requested <= 1'b1;
            end else begin
              chroma_requested <= 1'b1;
              final_state <= FINAL_LUMA;
            end
          end
        end
        FINAL_LUMA: begin
          if (luma_sent) begin
            final_state <= FINAL_CHROMA;
          end
        end
        FINAL_CHROMA: begin
          if (chroma_sent) begin
            final_state <= FINAL_WAIT;
          end
        end
        FINAL_WAIT: begin
          if (rec_luma_last && rec_chroma_last) begin
            final_state <= FINAL_DONE;
          end
        end
        FINAL_DONE: begin
          if (finish) begin
            final_state <= FINAL_IDLE;
          end
        end
        default: final_state <= FINAL_IDLE;
      endcase

      // Predictions land in the buffers
      if (active && (mc_pred_valid || intra_pred_valid)) begin
        if (mc_pred_valid) begin
          if (!luma_pred_done) begin
            if (mc_pred_last) begin
              luma_pred_done <= 1'b1;
            end
          end else if (mc_pred_last) begin
            chroma_pred_done <= 1'b1;
          end
        end else begin
          if (!luma_pred_done) begin
            if (intra_pred_last) begin
              luma_pred_done <= 1'b1;
            end
          end else if (intra_pred_last) begin
            chroma_pred_done <= 1'b1;
          end
        end
      end

      // Blocks to the transform
      if (tq_valid && tq_ready) begin
        send_block <= send_block + 5'd1;
        if (send_block == 5'd15) begin
          luma_sent <= 1'b1;
        end
        if (send_block == 5'd23) begin
          chroma_sent <= 1'b1;
        end
      end
      if (active && rec_valid && rec_last) begin
        if (rec_block == 5'd15) begin
          rec_luma_last <= 1'b1;
        end else begin
          rec_chroma_last <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (active) begin
      if (mc_pred_valid) begin
        if (!luma_pred_done) begin
          pred_luma[mc_pred_row] <= mc_pred_data;
        end else begin
          pred_chroma[mc_pred_row[2:0]] <= mc_pred_data;
        end
      end else if (intra_pred_valid) begin
        if (!luma_pred_done) begin
          pred_luma[intra_pred_row] <= intra_pred_data;
        end else begin
          pred_chroma[intra_pred_row[2:0]] <= intra_pred_data;
        end
      end
    end
  end

  // Transform inputs: one I4x4 block, or the final pass's luma then chroma blocks
  assign tq_valid = (final_state == FINAL_LUMA && luma_pred_done && !luma_sent) ||
      (final_state == FINAL_CHROMA && chroma_pred_done && !chroma_sent);
  assign tq_kind = inter_win ?
      ((send_block < 5'd16) ? TQ_INTER_LUMA : TQ_INTER_CHROMA) :
      ((send_block < 5'd16) ? TQ_I16_LUMA : TQ_INTRA_CHROMA);

  // Blocks to the transform: the luma pass, then the chroma pass
  always_comb begin
    logic [1:0] x;
    logic [1:0] y;
    logic [1:0] chroma_block;
    logic component;
    x = '0;
    y = '0;
    chroma_block = '0;
    component = 1'b0;
    tq_residual = '0;
    tq_pred = '0;
    tq_block = send_block;
    tq_last = (send_block == 5'd15) || (send_block == 5'd23);
    if (send_block < 5'd16) begin
      x = block_x(send_block[3:0]);
      y = block_y(send_block[3:0]);
      for (int row = 0; row < 4; row++) begin
        for (int column = 0; column < 4; column++) begin
          tq_pred[4*row+column] = pred_luma[4*y+2'(row)][4*x+2'(column)];
          tq_residual[4*row+column] = 9'({1'b0, source_luma[4*y+2'(row)][4*x+2'(column)]}) -
              9'({1'b0, pred_luma[4*y+2'(row)][4*x+2'(column)]});
        end
      end
    end else begin
      chroma_block = send_block[1:0];
      component = send_block[2];
      x = {1'b0, chroma_block[0]};
      y = {1'b0, chroma_block[1]};
      for (int row = 0; row < 4; row++) begin
        for (int column = 0; column < 4; column++) begin
          tq_pred[4*row+column] = pred_chroma[4*y[0]+2'(row)][2*(4*x[0]+2'(column))+component];
          tq_residual[4*row+column] =
              9'({1'b0, source_chroma[4*y[0]+2'(row)][2*(4*x[0]+2'(column))+component]}) -
              9'({1'b0, pred_chroma[4*y[0]+2'(row)][2*(4*x[0]+2'(column))+component]});
        end
      end
    end
  end

  // Reconstructed blocks, of the I4x4 loop too
  always_ff @(posedge clk) begin
    if (rec_valid) begin
      if (rec_block < 5'd16) begin
        for (int row = 0; row < 4; row++) begin
          for (int column = 0; column < 4; column++) begin
            rec_luma[4*block_y(rec_block[3:0])+2'(row)][4*block_x(rec_block[3:0])+2'(column)] <=
                rec_data[4*row+column];
          end
        end
      end else begin
        for (int row = 0; row < 4; row++) begin
          for (int column = 0; column < 4; column++) begin
            rec_chroma[4*rec_block[1]+2'(row)][2*(4*rec_block[0]+2'(column))+rec_block[2]]
                <= rec_data[4*row+column];
          end
        end
      end
    end
  end

  // Levels to the coefficient buffer, counts and the bit bounds
  always_ff @(posedge clk) begin
    if (lvl_valid) begin
      if (lvl_row >= 5'(COEF_ROW_LUMA) && lvl_row < 5'(COEF_ROW_LUMA_DC)) begin
        luma_counts[4'(lvl_row-5'(COEF_ROW_LUMA))] <= lvl_count;
      end else if (lvl_row == 5'(COEF_ROW_LUMA_DC)) begin
        luma_dc_count <= lvl_count;
      end else if (lvl_row < 5'(COEF_ROW_CHROMA_DC)) begin
        chroma_counts[3'(lvl_row-5'(COEF_ROW_CB))] <= lvl_count;
      end else begin
        chroma_dc_count <= lvl_count;
      end
    end
    if (clear) begin
      luma_dc_count <= '0;
    end
  end


  sqb_enc_bitbound u_bound_final (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .in_valid    (lvl_valid && active),
      .in_levels   (lvl_data),
      .in_chroma_dc(lvl_row == 5'(COEF_ROW_CHROMA_DC)),
      .total       (bound_final)
  );

endmodule
