// Encoder mode decision

module sqb_enc_decide
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit  frame,
    sqb_enc_mb_if.stage    mb,
    sqb_enc_src_if.decide  src,
    sqb_enc_side_if.decide side,
    sqb_enc_mc_if.decide   mc,
    sqb_enc_intra_if.decide intra,
    sqb_enc_tq_if.decide   tq,
    sqb_enc_rec_if.decide  rec,
    sqb_enc_coef_if.decide coef,
    sqb_enc_stat_if.decide stat
);
  localparam int unsigned ROWS = MB_SIZE;
  localparam int unsigned CHROMA_ROWS = MB_SIZE / 2;
  localparam int unsigned SOURCE_READS = ROWS + CHROMA_ROWS;
  localparam int unsigned CANDIDATES = 3;
  localparam int unsigned CAND_SLOTS = 4;
  localparam int unsigned LAMBDA_W = 7;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_LOAD,
    STATE_SETUP,
    STATE_DROP,
    STATE_EVAL,
    STATE_CHOOSE,
    STATE_ROUTE,
    STATE_CHROMA,
    STATE_FINAL,
    STATE_BOUND,
    STATE_WRITE,
    STATE_COMMIT,
    STATE_REC,
    STATE_DONE
  } state_e;

  state_e state;

  // Macroblock and frame settings
  mb_pos_t pos;
  logic p_frame;
  logic i4_enabled;
  logic side_taken;
  side_rec_t side_rec;
  logic [QP_W-1:0] qp;
  logic [LAMBDA_W-1:0] lambda;
  logic [COST_W-1:0] penalty;

  // Source macroblock
  logic [ROWS-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_luma;
  logic [CHROMA_ROWS-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_chroma;
  logic [4:0] read_count;
  logic [4:0] land_count;
  logic [SRC_LATENCY-1:0] read_line;
  logic [SRC_LATENCY-1:0][4:0] read_index_line;

  // Neighbours and vectors
  logic nb_seen;
  nb_info_t nb_a;
  nb_info_t nb_b;
  nb_info_t nb_c;
  nb_info_t nb_d;
  mv_t mvp;
  mv_t mv_skip;
  logic [1:0] setup_step;

  // Inter candidates
  logic [CAND_SLOTS-1:0] cand_eval;
  logic [CAND_SLOTS-1:0] cand_drop;
  mv_t [CAND_SLOTS-1:0] cand_mv;
  logic cand_mc_valid;
  mv_t cand_mc_mv;
  logic inter_done;
  logic chosen;

  // Intra evaluation
  logic intra_start;
  logic [15:0][3:0] i4_modes;
  logic [15:0][3:0] i4_pred_modes;
  logic [COST_W-1:0] i4_total;
  logic i4_evaluated;

  // Chroma mode
  logic chroma_requesting;
  logic [1:0] chroma_issue_mode;
  logic chroma_done;
  logic [1:0] chroma_mode;

  // Choice
  logic inter_win;
  logic i16_win;
  logic i4_win;
  logic [COST_W-1:0] best_cost;
  mv_t best_mv;
  logic [1:0] i16_mode;
  logic [COST_W-1:0] i16_cost;

  // Final pass
  logic [ROWS-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] rec_luma;
  logic [CHROMA_ROWS-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] rec_chroma;
  logic [15:0][COUNT_W-1:0] luma_counts;
  logic [7:0][COUNT_W-1:0] chroma_counts;
  logic [COUNT_W-1:0] luma_dc_count;
  logic [COUNT_W-1:0] chroma_dc_count;

  // Bound and header
  logic [15:0] bound_i4;
  logic [15:0] bound_final;
  logic [3:0] bound_wait;
  logic pcm;
  mb_kind_e kind;
  coef_header_t header;
  logic [4:0] write_row;
  logic [4:0] rec_row;

  // Transform port drivers of the I4x4 loop and the final pass
  logic tq_i4_valid;
  logic [3:0] tq_i4_block;
  logic [15:0][8:0] tq_i4_residual;
  logic [15:0][SAMPLE_W-1:0] tq_i4_pred;
  logic eval_done;
  logic eval_req_valid;
  pred_kind_e eval_req_kind;
  logic [3:0] eval_req_mode;
  logic [3:0] eval_req_block;
  logic tq_final_valid;
  tq_kind_e tq_final_kind;
  logic [4:0] tq_final_block;
  logic tq_final_last;
  logic [15:0][8:0] tq_final_residual;
  logic [15:0][SAMPLE_W-1:0] tq_final_pred;
  logic final_done;
  logic final_mc_valid;
  logic final_mc_chroma;
  logic unused_fields;

  logic final_intra_luma;
  logic final_intra_chroma;
  logic pcm_next;

  // Vector inside the window's reach
  function automatic logic in_reach(mv_t value);
    return (value.x >= MV_W'(REACH_X_MIN)) && (value.x <= MV_W'(REACH_X_MAX)) &&
        (value.y >= MV_W'(REACH_Y_MIN)) && (value.y <= MV_W'(REACH_Y_MAX));
  endfunction

  // Macroblock handover
  assign mb.ready = (state == STATE_IDLE) && coef.space;
  assign p_frame = (frame.cfg.frame_type == FRAME_P);
  assign i4_enabled = p_frame ? frame.cfg.mode_enable[MODE_I4_PFRAME] :
      frame.cfg.mode_enable[MODE_I4_IFRAME];
  assign penalty = p_frame ? COST_W'(frame.cfg.intra_penalty) : '0;

  // Read the source macroblock: sixteen luma rows, then eight chroma rows
  assign src.rd_valid = (state == STATE_LOAD) && (read_count < 5'(SOURCE_READS));
  assign src.rd_chroma = (read_count >= 5'(ROWS));
  assign src.rd_row = (read_count >= 5'(ROWS)) ? 4'(read_count - 5'(ROWS)) : read_count[3:0];

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      read_count <= '0;
      land_count <= '0;
      read_line  <= '0;
    end else begin
      read_line <= {read_line[SRC_LATENCY-2:0], src.rd_valid};
      if (mb.valid && mb.ready) begin
        read_count <= '0;
        land_count <= '0;
      end else if (src.rd_valid) begin
        read_count <= read_count + 5'd1;
      end
      if (read_line[SRC_LATENCY-1]) begin
        land_count <= land_count + 5'd1;
      end
    end
    read_index_line <= {read_index_line[SRC_LATENCY-2:0], read_count};
  end

  always_ff @(posedge clk) begin
    if (read_line[SRC_LATENCY-1]) begin
      if (read_index_line[SRC_LATENCY-1] < 5'(ROWS)) begin
        source_luma[read_index_line[SRC_LATENCY-1][3:0]] <= src.rd_data;
      end else begin
        source_chroma[3'(read_index_line[SRC_LATENCY-1]-5'(ROWS))] <= src.rd_data;
      end
    end
  end

  // Side information and neighbours of the macroblock
  assign side.ready = (state == STATE_LOAD) && !side_taken;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      side_taken <= 1'b0;
      side_rec <= '0;
      nb_seen <= 1'b0;
    end else if (mb.valid && mb.ready) begin
      side_taken <= 1'b0;
      nb_seen <= 1'b0;
    end else begin
      if (side.valid && side.ready) begin
        side_taken <= 1'b1;
        side_rec   <= frame.cfg.side_enable ? side.rec : '0;
      end
      if (state == STATE_LOAD && intra.nb_valid && !nb_seen) begin
        nb_seen <= 1'b1;
        nb_a <= intra.nb_a;
        nb_b <= intra.nb_b;
        nb_c <= intra.nb_c;
        nb_d <= intra.nb_d;
      end
    end
  end

  assign intra.mb_start = mb.valid && mb.ready;
  assign intra.pos = mb.pos;

  sqb_enc_mvpred u_mvpred (
      .clk    (clk),
      .nb_a   (nb_a),
      .nb_b   (nb_b),
      .nb_c   (nb_c),
      .nb_d   (nb_d),
      .mvp    (mvp),
      .mv_skip(mv_skip)
  );

  // Main state
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      state <= STATE_IDLE;
      pos <= '0;
      setup_step <= '0;
      qp <= '0;
      cand_eval <= '0;
      cand_drop <= '0;
      cand_mv <= '0;
      intra_start <= 1'b0;
      bound_wait <= '0;
      write_row <= '0;
      rec_row <= '0;
    end else begin
      intra_start <= 1'b0;
      case (state)
        STATE_IDLE: begin
          if (mb.valid && mb.ready) begin
            pos   <= mb.pos;
            state <= STATE_LOAD;
          end
        end

        // Source rows, side record and neighbours
        STATE_LOAD: begin
          if (land_count == 5'(SOURCE_READS) && side_taken && nb_seen) begin
            state <= STATE_SETUP;
            setup_step <= '0;
          end
        end

        // QP, lambda, vectors and candidates
        STATE_SETUP: begin
          setup_step <= setup_step + 2'd1;
          if (setup_step == 2'd0) begin
            logic signed [QP_W+2:0] offset_qp;
            offset_qp = $signed((QP_W + 3)'(frame.cfg.qp)) + (QP_W + 3)'(side_rec.qp_offset);
            if (offset_qp < 0) begin
              qp <= '0;
            end else if (offset_qp > (QP_W + 3)'(QP_MAX)) begin
              qp <= QP_W'(QP_MAX);
            end else begin
              qp <= QP_W'(offset_qp);
            end
          end
          if (setup_step == 2'd3) begin
            logic inter;
            logic [CANDIDATES-1:0] wanted;
            mv_t [CANDIDATES-1:0] vectors;
            inter = p_frame && !side_rec.flags[SIDE_FLAG_INTRA];
            vectors[0] = mv_skip;
            vectors[1] = '0;
            vectors[2] = side_rec.mv;
            wanted[0] = inter;
            wanted[1] = inter && (mv_skip != '0);
            wanted[2] = inter && frame.cfg.side_enable && side_rec.flags[SIDE_FLAG_VALID] &&
                frame.cfg.mode_enable[MODE_EXTERNAL] && (side_rec.mv != mv_skip) &&
                (side_rec.mv != '0);
            for (int index = 0; index < CANDIDATES; index++) begin
              cand_mv[index]   <= vectors[index];
              cand_eval[index] <= wanted[index] && in_reach(vectors[index]);
              cand_drop[index] <= wanted[index] && !in_reach(vectors[index]);
            end
            state <= STATE_DROP;
          end
        end

        // Count dropped candidates one a cycle, then evaluate
        STATE_DROP: begin
          if (cand_drop[0]) begin
            cand_drop[0] <= 1'b0;
          end else if (cand_drop[1]) begin
            cand_drop[1] <= 1'b0;
          end else if (cand_drop[2]) begin
            cand_drop[2] <= 1'b0;
          end else begin
            intra_start <= 1'b1;
            state <= STATE_EVAL;
          end
        end

        STATE_EVAL: begin
          if (inter_done && eval_done && !intra_start) begin
            state <= STATE_CHOOSE;
          end
        end

        STATE_CHOOSE: begin
          if (chosen) begin
            state <= STATE_ROUTE;
          end
        end

        // Intra winners choose their chroma mode first
        STATE_ROUTE: state <= inter_win ? STATE_FINAL : STATE_CHROMA;

        STATE_CHROMA: begin
          if (chroma_done) begin
            state <= STATE_FINAL;
          end
        end

        STATE_FINAL: begin
          if (final_done) begin
            state <= STATE_BOUND;
            bound_wait <= '0;
          end
        end

        // Let the bound sums settle
        STATE_BOUND: begin
          bound_wait <= bound_wait + 4'd1;
          if (bound_wait == 4'd9) begin
            state <= STATE_WRITE;
            write_row <= pcm_next ? 5'd1 : 5'd0;
          end
        end

        // PCM rows, then the header row and the commit
        STATE_WRITE: begin
          if (write_row == 5'd0) begin
            state <= STATE_COMMIT;
          end else if (write_row == 5'(PCM_ROWS)) begin
            write_row <= '0;
          end else begin
            write_row <= write_row + 5'd1;
          end
        end

        STATE_COMMIT: begin
          state   <= STATE_REC;
          rec_row <= '0;
        end

        // Reconstruction rows once the buffer has room, then the commits
        STATE_REC: begin
          if (rec_row != '0 || rec.space) begin
            rec_row <= rec_row + 5'd1;
            if (rec_row == 5'(ROWS + CHROMA_ROWS - 1)) begin
              state <= STATE_DONE;
            end
          end
        end

        STATE_DONE: state <= STATE_IDLE;
        default: state <= STATE_IDLE;
      endcase
    end
  end

  assign stat.dropped = (state == STATE_DROP) && (|cand_drop);

  // Candidates, chroma modes and the choice
  sqb_enc_decide_cost #(
      .CAND_SLOTS(CAND_SLOTS),
      .LAMBDA_W  (LAMBDA_W)
  ) u_cost (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (frame.start),
      .setup           (state == STATE_SETUP),
      .set_lambda      (state == STATE_SETUP && setup_step == 2'd1),
      .drop            (state == STATE_DROP),
      .start           (intra_start),
      .eval            (state == STATE_EVAL),
      .choose          (state == STATE_CHOOSE),
      .chroma          (state == STATE_CHROMA),
      .inter_done      (inter_done),
      .chosen          (chosen),
      .chroma_done     (chroma_done),
      .cand_eval       (cand_eval),
      .cand_mv         (cand_mv),
      .mvp             (mvp),
      .qp              (qp),
      .lambda          (lambda),
      .source_luma     (source_luma),
      .source_chroma   (source_chroma),
      .mc_valid        (cand_mc_valid),
      .mc_mv           (cand_mc_mv),
      .mc_ready        (mc.cmd_ready),
      .mc_pred_valid   (mc.pred_valid),
      .mc_pred_row     (mc.pred_row),
      .mc_pred_data    (mc.pred_data),
      .mc_pred_last    (mc.pred_last),
      .chroma_req_valid(chroma_requesting),
      .chroma_req_mode (chroma_issue_mode),
      .intra_ready     (intra.req_ready),
      .intra_pred_valid(intra.pred_valid),
      .intra_pred_row  (intra.pred_row),
      .intra_pred_data (intra.pred_data),
      .intra_pred_avail(intra.pred_avail),
      .intra_pred_last (intra.pred_last),
      .i16_cost        (i16_cost),
      .i4_total        (i4_total),
      .i4_evaluated    (i4_evaluated),
      .penalty         (penalty),
      .inter_win       (inter_win),
      .i16_win         (i16_win),
      .i4_win          (i4_win),
      .best_mv         (best_mv),
      .best_cost       (best_cost),
      .chroma_mode     (chroma_mode)
  );

  // Motion compensation commands: candidates, then the winner's luma and chroma
  assign mc.cmd_valid = cand_mc_valid || final_mc_valid;
  assign mc.cmd_chroma = final_mc_valid && final_mc_chroma;
  assign mc.cmd_mv = final_mc_valid ? best_mv : cand_mc_mv;
  assign mc.cmd_mx = pos.mx;
  assign mc.cmd_my = pos.my;

  // Intra evaluation: I16x16 modes, then the I4x4 loop, on the second SATD unit

  always_comb begin
    intra.req_valid = eval_req_valid;
    intra.req_kind  = eval_req_kind;
    intra.req_mode  = eval_req_mode;
    intra.req_block = eval_req_block;
    if (chroma_requesting) begin
      intra.req_valid = 1'b1;
      intra.req_kind  = PRED_CHROMA;
      intra.req_mode  = {2'b00, chroma_issue_mode};
    end else if (final_intra_luma) begin
      intra.req_valid = 1'b1;
      intra.req_mode  = {2'b00, i16_mode};
    end else if (final_intra_chroma) begin
      intra.req_valid = 1'b1;
      intra.req_kind  = PRED_CHROMA;
      intra.req_mode  = {2'b00, chroma_mode};
    end
  end

  // I16x16 modes and the I4x4 loop on their own SATD unit
  sqb_enc_decide_intra u_intra_eval (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (frame.start),
      .start        (intra_start),
      .finish       (state == STATE_DONE),
      .done         (eval_done),
      .i16_all      (frame.cfg.mode_enable[MODE_I16]),
      .i4_enable    (i4_enabled),
      .lambda       (lambda),
      .penalty      (penalty),
      .nb_a         (nb_a),
      .nb_b         (nb_b),
      .source_luma  (source_luma),
      .req_valid    (eval_req_valid),
      .req_ready    (intra.req_ready),
      .req_kind     (eval_req_kind),
      .req_mode     (eval_req_mode),
      .req_block    (eval_req_block),
      .pred_valid   (intra.pred_valid),
      .pred_row     (intra.pred_row),
      .pred_data    (intra.pred_data),
      .pred_avail   (intra.pred_avail),
      .pred_last    (intra.pred_last),
      .blk_valid    (intra.blk_valid),
      .blk_index    (intra.blk_index),
      .blk_data     (intra.blk_data),
      .tq_valid     (tq_i4_valid),
      .tq_ready     (tq.in_ready),
      .tq_block     (tq_i4_block),
      .tq_residual  (tq_i4_residual),
      .tq_pred      (tq_i4_pred),
      .lvl_valid    (tq.lvl_valid),
      .lvl_data     (tq.lvl_data),
      .rec_valid    (tq.rec_valid),
      .rec_block    (tq.rec_block),
      .rec_data     (tq.rec_data),
      .i16_mode     (i16_mode),
      .i16_cost     (i16_cost),
      .i4_evaluated (i4_evaluated),
      .i4_total     (i4_total),
      .i4_modes     (i4_modes),
      .i4_pred_modes(i4_pred_modes),
      .bound_i4     (bound_i4)
  );

  // Final pass: the winner's predictions, then its blocks through the transform
  sqb_enc_decide_final u_final (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (frame.start),
      .active          (state == STATE_FINAL),
      .finish          (state == STATE_DONE),
      .clear           (state == STATE_SETUP),
      .done            (final_done),
      .inter_win       (inter_win),
      .i16_win         (i16_win),
      .i4_win          (i4_win),
      .source_luma     (source_luma),
      .source_chroma   (source_chroma),
      .mc_valid        (final_mc_valid),
      .mc_chroma       (final_mc_chroma),
      .mc_ready        (mc.cmd_ready),
      .mc_pred_valid   (mc.pred_valid),
      .mc_pred_row     (mc.pred_row),
      .mc_pred_data    (mc.pred_data),
      .mc_pred_last    (mc.pred_last),
      .intra_luma      (final_intra_luma),
      .intra_chroma    (final_intra_chroma),
      .intra_ready     (intra.req_ready),
      .intra_pred_valid(intra.pred_valid),
      .intra_pred_row  (intra.pred_row),
      .intra_pred_data (intra.pred_data),
      .intra_pred_last (intra.pred_last),
      .tq_valid        (tq_final_valid),
      .tq_ready        (tq.in_ready),
      .tq_kind         (tq_final_kind),
      .tq_block        (tq_final_block),
      .tq_last         (tq_final_last),
      .tq_residual     (tq_final_residual),
      .tq_pred         (tq_final_pred),
      .lvl_valid       (tq.lvl_valid),
      .lvl_row         (tq.lvl_row),
      .lvl_data        (tq.lvl_data),
      .lvl_count       (tq.lvl_count),
      .rec_valid       (tq.rec_valid),
      .rec_block       (tq.rec_block),
      .rec_data        (tq.rec_data),
      .rec_last        (tq.rec_last),
      .rec_luma        (rec_luma),
      .rec_chroma      (rec_chroma),
      .luma_counts     (luma_counts),
      .chroma_counts   (chroma_counts),
      .luma_dc_count   (luma_dc_count),
      .chroma_dc_count (chroma_dc_count),
      .bound_final     (bound_final)
  );

  // Transform inputs: one I4x4 block, or the final pass's blocks
  always_comb begin
    tq.in_valid = tq_i4_valid || tq_final_valid;
    tq.in_qp = qp;
    if (tq_i4_valid) begin
      tq.in_kind = TQ_I4;
      tq.in_block = {1'b0, tq_i4_block};
      tq.in_last = 1'b1;
      tq.in_pred = tq_i4_pred;
      tq.in_residual = tq_i4_residual;
    end else begin
      tq.in_kind = tq_final_kind;
      tq.in_block = tq_final_block;
      tq.in_last = tq_final_last;
      tq.in_pred = tq_final_pred;
      tq.in_residual = tq_final_residual;
    end
  end

  // Kind, pattern, I_PCM fallback and the header row
  sqb_enc_decide_header u_header (
      .clk            (clk),
      .take           (state == STATE_BOUND && bound_wait == 4'd9),
      .inter_win      (inter_win),
      .i16_win        (i16_win),
      .i4_win         (i4_win),
      .best_mv        (best_mv),
      .mvp            (mvp),
      .mv_skip        (mv_skip),
      .i16_mode       (i16_mode),
      .chroma_mode    (chroma_mode),
      .i4_modes       (i4_modes),
      .i4_pred_modes  (i4_pred_modes),
      .luma_counts    (luma_counts),
      .chroma_counts  (chroma_counts),
      .luma_dc_count  (luma_dc_count),
      .chroma_dc_count(chroma_dc_count),
      .bound_final    (bound_final),
      .bound_i4       (bound_i4),
      .pos            (pos),
      .qp             (qp),
      .pcm_next       (pcm_next),
      .pcm            (pcm),
      .kind           (kind),
      .header         (header)
  );

  // Coefficient buffer writes: transform levels, PCM samples, the header, then the commit
  always_comb begin
    coef.wr_valid = tq.lvl_valid;
    coef.wr_row   = tq.lvl_row;
    coef.wr_data  = tq.lvl_data;
    coef.commit   = (state == STATE_COMMIT);
    if (state == STATE_WRITE) begin
      coef.wr_valid = 1'b1;
      coef.wr_row   = write_row;
      if (write_row == '0) begin
        coef.wr_data = header;
      end else if (write_row <= 5'd8) begin
        coef.wr_data = {
          source_luma[{write_row[2:0]-3'd1, 1'b1}], source_luma[{write_row[2:0]-3'd1, 1'b0}]
        };
      end else begin
        for (int pair = 0; pair < 32; pair++) begin
          coef.wr_data[pair*SAMPLE_W+:SAMPLE_W] =
              source_chroma[(write_row[0] ? 0 : 4)+pair/8][2*(pair%8)+((write_row>=5'd11)?1:0)];
        end
      end
    end
  end

  // Reconstruction rows, the source for I_PCM
  assign rec.wr_valid = (state == STATE_REC) && (rec_row != '0 || rec.space);
  assign rec.wr_chroma = (rec_row >= 5'(ROWS));
  assign rec.wr_row = (rec_row >= 5'(ROWS)) ? 4'(rec_row - 5'(ROWS)) : rec_row[3:0];
  assign rec.wr_mx = pos.mx;
  assign rec.wr_data = (rec_row >= 5'(ROWS)) ?
      (pcm ? source_chroma[3'(rec_row - 5'(ROWS))] : rec_chroma[3'(rec_row - 5'(ROWS))]) :
      (pcm ? source_luma[rec_row[3:0]] : rec_luma[rec_row[3:0]]);
  assign rec.commit = (state == STATE_DONE);

  // Line store and neighbours
  assign intra.commit_valid = (state == STATE_DONE);
  assign intra.commit_kind = kind;
  assign intra.commit_mv = (kind == KIND_INTER || kind == KIND_SKIP) ? best_mv : '0;
  assign intra.commit_modes = (kind == KIND_I4X4) ? i4_modes : {16{I4_DC}};

  assign unused_fields = ^{pos.avail_c, pos.avail_d, side_rec.reserved};

  // Results
  assign stat.mb_valid = (state == STATE_DONE);
  assign stat.mb_kind = kind;
  assign stat.mb_cost = best_cost;
  assign mb.done = (state == STATE_DONE);
endmodule
