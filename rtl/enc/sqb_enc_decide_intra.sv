// Encoder intra evaluation

module sqb_enc_decide_intra
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // One macroblock: start, then finish once its results are taken
    input  logic start,
    input  logic finish,
    output logic done,

    // Settings and inputs of the macroblock
    input logic i16_all,
    input logic i4_enable,
    input logic [6:0] lambda,
    input logic [COST_W-1:0] penalty,
    input nb_info_t nb_a,
    input nb_info_t nb_b,
    input logic [MB_SIZE-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_luma,

    // Prediction requests and their predictions
    output logic req_valid,
    input logic req_ready,
    output pred_kind_e req_kind,
    output logic [3:0] req_mode,
    output logic [3:0] req_block,
    input logic pred_valid,
    input logic [3:0] pred_row,
    input logic [AXI_DW-1:0] pred_data,
    input logic pred_avail,
    input logic pred_last,

    // Reconstructed blocks of the loop back to intra prediction
    output logic blk_valid,
    output logic [3:0] blk_index,
    output logic [AXI_DW-1:0] blk_data,

    // The loop's blocks through the transform
    output logic tq_valid,
    input logic tq_ready,
    output logic [3:0] tq_block,
    output logic [15:0][8:0] tq_residual,
    output logic [15:0][SAMPLE_W-1:0] tq_pred,
    input logic lvl_valid,
    input logic [COEF_W-1:0] lvl_data,
    input logic rec_valid,
    input logic [4:0] rec_block,
    input logic [15:0][SAMPLE_W-1:0] rec_data,

    // Results
    output logic [1:0] i16_mode,
    output logic [COST_W-1:0] i16_cost,
    output logic i4_evaluated,
    output logic [COST_W-1:0] i4_total,
    output logic [15:0][3:0] i4_modes,
    output logic [15:0][3:0] i4_pred_modes,
    output logic [15:0] bound_i4
);
  localparam int unsigned SATD_SUM_W = 20;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned TAG_I4 = 16;

  typedef enum logic [2:0] {
    INTRA_IDLE,
    INTRA_I16,
    INTRA_I16_WAIT,
    INTRA_I4_REQUEST,
    INTRA_I4_CHOOSE,
    INTRA_I4_TRANSFORM,
    INTRA_I4_WAIT,
    INTRA_DONE
  } intra_state_e;

  intra_state_e intra_state;

  // I16x16 modes
  logic i16_requesting;
  logic [1:0] i16_mode_next;
  logic i16_issue_done;
  logic [1:0] i16_rx_mode;
  logic [3:0] i16_avail;
  logic [3:0] i16_eval;
  logic [3:0][4:0] i16_blocks;
  logic [3:0][SATD_SUM_W-1:0] i16_satd;
  logic [1:0] i16_best_mode;
  logic [SATD_SUM_W-1:0] i16_best_satd;
  logic [SATD_SUM_W-1:0] i16_satd_q;

  // I4x4 loop
  logic i4_requesting;
  logic [3:0] i4_block;
  logic [3:0] i4_request_mode;
  logic [3:0] i4_rx_mode;
  logic [3:0] i4_satd_count;
  logic [15:0] i4_avail;
  logic [15:0][15:0][SAMPLE_W-1:0] i4_preds;
  logic [3:0] i4_best_mode;
  logic [COST_W-1:0] i4_best_cost;
  logic i4_best_found;
  logic [3:0] i4_predicted;
  logic i4_rec_seen;
  logic i4_lvl_seen;
  logic tq_i4_valid;
  logic [15:0][SAMPLE_W-1:0] source_block;
  logic diff_valid;
  logic [TAG_W-1:0] diff_tag;
  logic signed [15:0][8:0] diff_block;
  logic cost_valid;
  logic [3:0] cost_mode;
  logic [COST_W-1:0] cost_value;

  // SATD of rows and blocks
  logic band2_valid;
  logic signed [15:0][8:0] band2_row;
  logic [1:0] band2_index;
  logic [TAG_W-1:0] band2_tag;
  logic blocks2_valid;
  logic signed [15:0][8:0] blocks2;
  logic [1:0] blocks2_column;
  logic [TAG_W-1:0] blocks2_tag;
  logic satd2_in_valid;
  logic signed [15:0][8:0] satd2_in;
  logic [TAG_W-1:0] satd2_in_tag;
  logic satd2_valid;
  logic [15:0] satd2;
  logic [TAG_W-1:0] satd2_tag;
  logic unused_inputs;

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

  // Block index from its position
  function automatic logic [3:0] block_at(logic [1:0] x, logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // Difference of a source row and a prediction row
  function automatic logic signed [15:0][8:0] row_diff(logic [MB_SIZE-1:0][SAMPLE_W-1:0] source,
                                                       logic [MB_SIZE-1:0][SAMPLE_W-1:0] pred);
    logic signed [15:0][8:0] result;
    for (int index = 0; index < MB_SIZE; index++) begin
      result[index] = 9'({1'b0, source[index]}) - 9'({1'b0, pred[index]});
    end
    return result;
  endfunction

  assign unused_inputs = ^{blocks2_column, rec_block[4], nb_a.mv, nb_b.mv};

  // Requests: the I16x16 modes, then nine modes a block
  assign i16_requesting = (intra_state == INTRA_I16) && !i16_issue_done;
  assign i4_requesting = (intra_state == INTRA_I4_REQUEST) && (i4_request_mode < 4'(I4_MODES));
  assign req_valid = i16_requesting || i4_requesting;
  assign req_kind = i4_requesting ? PRED_I4 : PRED_I16;
  assign req_mode = i4_requesting ? i4_request_mode : {2'b00, i16_mode_next};
  assign req_block = i4_block;
  assign done = (intra_state == INTRA_DONE);

  // The chosen block to the transform, and its reconstruction back to intra prediction
  assign tq_valid = tq_i4_valid;
  assign tq_block = i4_block;
  assign tq_pred = i4_preds[i4_best_mode];

  always_comb begin
    for (int index = 0; index < 16; index++) begin
      tq_residual[index] = 9'({1'b0, source_block[index]}) - 9'({1'b0, tq_pred[index]});
    end
  end

  assign blk_valid = (intra_state == INTRA_I4_WAIT) && rec_valid;
  assign blk_index = rec_block[3:0];
  assign blk_data  = rec_data;

  // Predicted I4x4 mode: DC where a neighbour block is missing, else the smaller neighbour mode,
  // a block outside an I4x4 macroblock counting as DC
  always_comb begin
    logic [1:0] x;
    logic [1:0] y;
    logic left_avail;
    logic top_avail;
    logic [3:0] left_mode;
    logic [3:0] top_mode;
    x = block_x(i4_block);
    y = block_y(i4_block);
    if (x != '0) begin
      left_avail = 1'b1;
      left_mode  = i4_modes[block_at(x-2'd1, y)];
    end else begin
      left_avail = nb_a.avail;
      left_mode  = (nb_a.kind == KIND_I4X4) ? nb_a.edge_modes[y] : I4_DC;
    end
    if (y != '0) begin
      top_avail = 1'b1;
      top_mode  = i4_modes[block_at(x, y-2'd1)];
    end else begin
      top_avail = nb_b.avail;
      top_mode  = (nb_b.kind == KIND_I4X4) ? nb_b.edge_modes[x] : I4_DC;
    end
    if (!left_avail || !top_avail) begin
      i4_predicted = I4_DC;
    end else begin
      i4_predicted = (left_mode < top_mode) ? left_mode : top_mode;
    end
  end

  // Rows of I16x16 predictions, and the difference blocks of I4x4 predictions
  always_comb begin
    band2_valid = (intra_state == INTRA_I16 || intra_state == INTRA_I16_WAIT) && pred_valid;
    band2_row   = row_diff(source_luma[pred_row], pred_data);
    band2_index = pred_row[1:0];
    band2_tag   = TAG_W'(i16_rx_mode);
  end

  sqb_enc_band #(
      .TAG_W(TAG_W)
  ) u_band2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (band2_valid),
      .in_row    (band2_row),
      .in_index  (band2_index),
      .in_tag    (band2_tag),
      .out_valid (blocks2_valid),
      .out_block (blocks2),
      .out_column(blocks2_column),
      .out_tag   (blocks2_tag)
  );

  // Source of the current 4x4 block, gathered once the block starts
  always_ff @(posedge clk) begin
    logic [1:0] x;
    logic [1:0] y;
    x = block_x(i4_block);
    y = block_y(i4_block);
    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 4; column++) begin
        source_block[4*row+column] <= source_luma[4*y+2'(row)][4*x+2'(column)];
      end
    end
  end

  // Difference of each I4x4 prediction, registered ahead of the SATD unit
  always_ff @(posedge clk) begin
    diff_valid <= (intra_state == INTRA_I4_REQUEST) && pred_valid && rst_n && !flush;
    diff_tag   <= TAG_W'(TAG_I4) + TAG_W'(i4_rx_mode);
    for (int index = 0; index < 16; index++) begin
      diff_block[index] <= 9'({1'b0, source_block[index]}) -
          9'({1'b0, pred_data[index*SAMPLE_W+:SAMPLE_W]});
    end
  end

  always_comb begin
    satd2_in_valid = blocks2_valid || diff_valid;
    satd2_in = diff_valid ? diff_block : blocks2;
    satd2_in_tag = diff_valid ? diff_tag : blocks2_tag;
  end

  sqb_enc_satd #(
      .TAG_W(TAG_W)
  ) u_satd2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (satd2_in_valid),
      .in_diff  (satd2_in),
      .in_tag   (satd2_in_tag),
      .out_valid(satd2_valid),
      .out_satd (satd2),
      .out_tag  (satd2_tag)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      intra_state <= INTRA_IDLE;
      i16_mode_next <= '0;
      i16_issue_done <= 1'b0;
      i16_rx_mode <= '0;
      i16_avail <= '0;
      i16_eval <= '0;
      i16_blocks <= '0;
      i16_satd <= '0;
      i4_block <= '0;
      i4_request_mode <= '0;
      i4_rx_mode <= '0;
      i4_satd_count <= '0;
      i4_avail <= '0;
      i4_best_mode <= '0;
      i4_best_cost <= '0;
      i4_best_found <= 1'b0;
      i4_modes <= '0;
      i4_pred_modes <= '0;
      i4_total <= '0;
      i4_evaluated <= 1'b0;
      i4_rec_seen <= 1'b0;
      i4_lvl_seen <= 1'b0;
      tq_i4_valid <= 1'b0;
    end else begin
      case (intra_state)
        INTRA_IDLE: begin
          if (start) begin
            intra_state <= INTRA_I16;
            i16_mode_next <= i16_all ? 2'd0 : I16_DC;
            i16_issue_done <= 1'b0;
            i16_rx_mode <= i16_all ? 2'd0 : I16_DC;
            i16_eval <= i16_all ? 4'b1111 : 4'b0100;
            i16_avail <= '0;
            i16_blocks <= '0;
            i16_satd <= '0;
            i4_evaluated <= 1'b0;
            i4_modes <= {16{I4_DC}};
            i4_total <= '0;
          end
        end

        // One request a mode, then its sixteen SATD blocks
        INTRA_I16: begin
          if (i16_requesting && req_ready) begin
            if (i16_mode_next == 2'd3 || !i16_all) begin
              i16_issue_done <= 1'b1;
            end else begin
              i16_mode_next <= i16_mode_next + 2'd1;
            end
          end
          if (i16_issue_done) begin
            intra_state <= INTRA_I16_WAIT;
          end
        end

        INTRA_I16_WAIT: begin
          if ((i16_blocks[0] == 5'd16 || !i16_eval[0]) && (i16_blocks[1] == 5'd16 || !i16_eval[1]) &&
              (i16_blocks[2] == 5'd16 || !i16_eval[2]) &&
              (i16_blocks[3] == 5'd16 || !i16_eval[3])) begin
            if (i4_enable) begin
              intra_state <= INTRA_I4_REQUEST;
              i4_block <= '0;
              i4_request_mode <= '0;
              i4_rx_mode <= '0;
              i4_satd_count <= '0;
              i4_best_found <= 1'b0;
            end else begin
              intra_state <= INTRA_DONE;
            end
          end
        end

        // Nine mode requests of a block; their SATDs come back in order
        INTRA_I4_REQUEST: begin
          if (i4_requesting && req_ready) begin
            i4_request_mode <= i4_request_mode + 4'd1;
          end
          if (pred_valid) begin
            i4_preds[i4_rx_mode] <= pred_data;
            i4_avail[i4_rx_mode] <= pred_avail;
            i4_rx_mode <= i4_rx_mode + 4'd1;
          end
          if (cost_valid) begin
            i4_satd_count <= i4_satd_count + 4'd1;
            if (i4_avail[cost_mode] && (!i4_best_found || cost_value < i4_best_cost)) begin
              i4_best_found <= 1'b1;
              i4_best_mode  <= cost_mode;
              i4_best_cost  <= cost_value;
            end
            if (i4_satd_count == 4'(I4_MODES - 1)) begin
              intra_state <= INTRA_I4_CHOOSE;
            end
          end
        end

        // Keep the winning mode and send its residual through the transform
        INTRA_I4_CHOOSE: begin
          i4_modes[i4_block] <= i4_best_mode;
          i4_pred_modes[i4_block] <= i4_predicted;
          i4_total <= i4_total + i4_best_cost;
          tq_i4_valid <= 1'b1;
          i4_rec_seen <= 1'b0;
          i4_lvl_seen <= 1'b0;
          intra_state <= INTRA_I4_TRANSFORM;
        end

        INTRA_I4_TRANSFORM: begin
          if (tq_ready) begin
            tq_i4_valid <= 1'b0;
            intra_state <= INTRA_I4_WAIT;
          end
        end

        // The block's levels and reconstruction, then the next block
        INTRA_I4_WAIT: begin
          if (lvl_valid) begin
            i4_lvl_seen <= 1'b1;
          end
          if (rec_valid) begin
            i4_rec_seen <= 1'b1;
          end
          if (i4_rec_seen && i4_lvl_seen) begin
            if (i4_block == 4'd15) begin
              intra_state  <= INTRA_DONE;
              i4_evaluated <= 1'b1;
            end else begin
              intra_state <= INTRA_I4_REQUEST;
              i4_block <= i4_block + 4'd1;
              i4_request_mode <= '0;
              i4_rx_mode <= '0;
              i4_satd_count <= '0;
              i4_best_found <= 1'b0;
            end
          end
        end

        INTRA_DONE: begin
          if (finish) begin
            intra_state <= INTRA_IDLE;
          end
        end

        default: intra_state <= INTRA_IDLE;
      endcase

      // I16x16 rows come back in request order
      if ((intra_state == INTRA_I16 || intra_state == INTRA_I16_WAIT) && pred_valid) begin
        if (pred_row == '0) begin
          i16_avail[i16_rx_mode] <= pred_avail;
        end
        if (pred_last) begin
          i16_rx_mode <= i16_rx_mode + 2'd1;
        end
      end
      if (satd2_valid && satd2_tag < TAG_W'(4)) begin
        i16_blocks[satd2_tag[1:0]] <= i16_blocks[satd2_tag[1:0]] + 5'd1;
        i16_satd[satd2_tag[1:0]]   <= i16_satd[satd2_tag[1:0]] + SATD_SUM_W'(satd2);
      end
    end
  end

  // Cost of each I4x4 mode as its SATD comes back, compared in the next cycle
  always_ff @(posedge clk) begin
    logic [3:0] mode;
    mode = 4'(satd2_tag - TAG_W'(TAG_I4));
    cost_valid <= satd2_valid && (satd2_tag >= TAG_W'(TAG_I4)) && rst_n && !flush;
    cost_mode <= mode;
    cost_value <= COST_W'(satd2) + ((mode == i4_predicted) ? COST_W'(lambda) :
                                     COST_W'({lambda, 2'b00}));
  end

  // Best I16x16 mode, lowest SATD, ties to the lower mode. DC stands in when no other mode is
  // usable, and a usable mode of equal SATD then replaces it even if its number is higher. Every
  // pair of SATDs is compared at once to keep the choice to one comparator deep.
  always_comb begin
    logic [I16_MODES-1:0] usable;
    logic [I16_MODES-1:0][I16_MODES-1:0] below;
    logic [I16_MODES-1:0] wins;
    for (int mode = 0; mode < I16_MODES; mode++) begin
      usable[mode] = i16_eval[mode] && i16_avail[mode];
      for (int other = 0; other < I16_MODES; other++) begin
        below[mode][other] = i16_satd[mode] < i16_satd[other];
      end
    end

    // Take a usable mode below every lower usable mode and not above any higher one or DC
    for (int mode = 0; mode < I16_MODES; mode++) begin
      wins[mode] = usable[mode] && !below[I16_DC][mode];
      for (int other = 0; other < I16_MODES; other++) begin
        if (other < mode && usable[other] && !below[mode][other]) begin
          wins[mode] = 1'b0;
        end
        if (other > mode && usable[other] && below[other][mode]) begin
          wins[mode] = 1'b0;
        end
      end
    end

    // Fall back to DC when no usable mode wins
    i16_best_mode = I16_DC;
    i16_best_satd = i16_satd[I16_DC];
    for (int mode = 0; mode < I16_MODES; mode++) begin
      if (wins[mode]) begin
        i16_best_mode = 2'(mode);
        i16_best_satd = i16_satd[mode];
      end
    end
  end

  always_ff @(posedge clk) begin
    i16_mode   <= i16_best_mode;
    i16_satd_q <= i16_best_satd;
    i16_cost   <= COST_W'(i16_satd_q) + COST_W'({lambda, 2'b00}) + penalty;
  end

  sqb_enc_bitbound u_bound_i4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (start),
      .in_valid    (lvl_valid && intra_state == INTRA_I4_WAIT),
      .in_levels   (lvl_data),
      .in_chroma_dc(1'b0),
      .total       (bound_i4)
  );

endmodule
