// Encoder intra prediction and line store

module sqb_enc_intra
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit  frame,
    sqb_enc_intra_if.intra intra,
    sqb_enc_rec_if.observe rec
);
  localparam int unsigned PAIRS = MB_SIZE / 2;
  localparam int unsigned START_STEPS = 7;
  localparam int unsigned PLANE_W = 20;
  localparam int unsigned STORE_ADDR_W = $clog2(MAX_MB_COLS);

  // Line store entry: bottom luma row, bottom chroma row, vector, bottom I4x4 modes, kind
  typedef struct packed {
    logic [MB_SIZE-1:0][SAMPLE_W-1:0] luma;
    logic [MB_SIZE-1:0][SAMPLE_W-1:0] chroma;
    mv_t mv;
    logic [3:0][3:0] modes;
    mb_kind_e kind;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Neighbour macroblocks
  mb_pos_t pos;
  entry_t above;
  entry_t above_right;
  entry_t above_left;
  entry_t previous_above;
  logic [MB_SIZE-1:0][SAMPLE_W-1:0] left_luma;
  logic [PAIRS-1:0][1:0][SAMPLE_W-1:0] left_chroma;
  mv_t left_mv;
  mb_kind_e left_kind;
  logic [3:0][3:0] left_modes;

  // Macroblock start sequence
  logic [2:0] start_step;
  logic starting;
  logic store_enable;
  logic store_write;
  logic [STORE_ADDR_W-1:0] store_addr;
  entry_t store_wdata;
  entry_t store_rdata;

  // Reconstruction of the current macroblock
  logic [MB_SIZE-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] current;
  logic [MB_SIZE-1:0][SAMPLE_W-1:0] right_luma;
  logic [MB_SIZE-1:0][SAMPLE_W-1:0] bottom_luma;
  logic [PAIRS-1:0][1:0][SAMPLE_W-1:0] right_chroma;
  logic [MB_SIZE-1:0][SAMPLE_W-1:0] bottom_chroma;

  // Edge samples and sums for the 16x16 and chroma predictors
  logic [MB_SIZE-1:0][SAMPLE_W-1:0] top_luma;
  logic [PAIRS-1:0][1:0][SAMPLE_W-1:0] top_chroma;
  logic [SAMPLE_W-1:0] corner_luma;
  logic [1:0][SAMPLE_W-1:0] corner_chroma;
  logic [SAMPLE_W+4:0] top_sum;
  logic [SAMPLE_W+4:0] left_sum;
  logic [SAMPLE_W-1:0] dc_luma;
  logic [1:0][1:0][1:0][SAMPLE_W-1:0] dc_chroma;
  logic signed [PLANE_W-1:0] plane_h;
  logic signed [PLANE_W-1:0] plane_v;
  logic signed [PLANE_W-1:0] plane_b;
  logic signed [PLANE_W-1:0] plane_c;
  logic signed [PLANE_W-1:0] plane_a;
  logic signed [1:0][PLANE_W-1:0] chroma_h;
  logic signed [1:0][PLANE_W-1:0] chroma_v;
  logic signed [1:0][PLANE_W-1:0] chroma_b;
  logic signed [1:0][PLANE_W-1:0] chroma_c;
  logic signed [1:0][PLANE_W-1:0] chroma_a;
  logic signed [MB_SIZE-1:0][PLANE_W-1:0] plane_step;
  logic signed [1:0][PAIRS-1:0][PLANE_W-1:0] chroma_step;

  // Row predictions
  logic rows_active;
  pred_kind_e rows_kind;
  logic [1:0] rows_mode;
  logic [3:0] rows_index;
  logic rows_avail;
  logic signed [PLANE_W-1:0] row_base;
  logic signed [1:0][PLANE_W-1:0] chroma_row_base;
  logic [MB_SIZE-1:0][SAMPLE_W-1:0] row_pred;

  // Block predictions
  logic block_request;
  logic block_valid;
  logic [7:0][SAMPLE_W-1:0] block_top;
  logic [3:0][SAMPLE_W-1:0] block_left;
  logic [SAMPLE_W-1:0] block_corner;
  logic block_top_avail;
  logic block_top_right_avail;
  logic block_left_avail;
  logic block_corner_avail;
  logic [3:0] block_mode;
  logic [15:0][SAMPLE_W-1:0] block_pred;
  logic block_pred_avail;
  logic block_out;
  logic unused_fields;

  assign unused_fields = ^{pos.addr, pos.my, pos.first_in_slice, pos.last_in_slice,
                           pos.last_in_frame, above_right.luma[MB_SIZE-1:4], above_right.chroma};

  // Clip a plane sum to a sample
  function automatic logic [SAMPLE_W-1:0] clip_plane(logic signed [PLANE_W-1:0] value);
    logic signed [PLANE_W-1:0] shifted;
    shifted = value >>> 5;
    if (shifted < 0) begin
      return '0;
    end else if (shifted > 255) begin
      return 8'd255;
    end
    return SAMPLE_W'(shifted);
  endfunction

  // Column of a 4x4 block in luma4x4BlkIdx order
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

  // Line store, one entry a macroblock column
  sqb_ram_1p #(
      .DEPTH(MAX_MB_COLS),
      .WIDTH(ENTRY_W)
  ) u_store (
      .clk   (clk),
      .enable(store_enable),
      .write (store_write),
      .addr  (store_addr),
      .wdata (store_wdata),
      .rdata (store_rdata)
  );

  // Start: read B, then C; D is the entry the previous macroblock read as its B
  assign starting = (start_step != '0);
  assign store_write = intra.commit_valid;
  assign store_enable = store_write || (start_step == 3'd1) || (start_step == 3'd2);
  assign store_addr = store_write ? STORE_ADDR_W'(pos.mx) :
      ((start_step == 3'd1) ? STORE_ADDR_W'(pos.mx) : STORE_ADDR_W'(pos.mx + MB_COL_W'(1)));

  always_comb begin
    store_wdata.luma = bottom_luma;
    store_wdata.chroma = bottom_chroma;
    store_wdata.mv = intra.commit_mv;
    store_wdata.modes = {
      intra.commit_modes[15], intra.commit_modes[14], intra.commit_modes[11], intra.commit_modes[10]
    };
    store_wdata.kind = intra.commit_kind;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      start_step <= '0;
      pos <= '0;
    end else if (intra.mb_start) begin
      start_step <= 3'd1;
      pos <= intra.pos;
    end else if (start_step == 3'(START_STEPS)) begin
      start_step <= '0;
    end else if (starting) begin
      start_step <= start_step + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (intra.mb_start) begin
      above_left <= previous_above;
    end
    if (start_step == 3'd2) begin
      above <= store_rdata;
      previous_above <= store_rdata;
    end
    if (start_step == 3'd3) begin
      above_right <= store_rdata;
    end
  end

  // Left neighbour from the previous macroblock's last column and commit
  always_ff @(posedge clk) begin
    if (intra.commit_valid) begin
      left_luma <= right_luma;
      left_chroma <= right_chroma;
      left_mv <= intra.commit_mv;
      left_kind <= intra.commit_kind;
      left_modes <= {
        intra.commit_modes[15], intra.commit_modes[13], intra.commit_modes[7], intra.commit_modes[5]
      };
    end
  end

  // Note the reconstruction's last row and column as mode decision writes it
  always_ff @(posedge clk) begin
    if (rec.wr_valid && !rec.wr_chroma) begin
      right_luma[rec.wr_row] <= rec.wr_data[(MB_SIZE-1)*SAMPLE_W+:SAMPLE_W];
      if (rec.wr_row == 4'(MB_SIZE - 1)) begin
        bottom_luma <= rec.wr_data;
      end
    end
    if (rec.wr_valid && rec.wr_chroma) begin
      right_chroma[rec.wr_row[2:0]] <= rec.wr_data[(MB_SIZE-2)*SAMPLE_W+:2*SAMPLE_W];
      if (rec.wr_row == 4'(PAIRS - 1)) begin
        bottom_chroma <= rec.wr_data;
      end
    end
  end

  // Reconstructed 4x4 blocks of the I4x4 loop
  always_ff @(posedge clk) begin
    if (intra.blk_valid) begin
      for (int y = 0; y < 4; y++) begin
        for (int x = 0; x < 4; x++) begin
          current[4*block_y(intra.blk_index)+y][4*block_x(intra.blk_index)+x] <=
              intra.blk_data[(4*y+x)*SAMPLE_W+:SAMPLE_W];
        end
      end
    end
  end

  // Edge samples, DC values and plane parameters, over the start steps
  assign top_luma = above.luma;
  assign top_chroma = above.chroma;
  assign corner_luma = above_left.luma[MB_SIZE-1];
  assign corner_chroma = above_left.chroma[MB_SIZE-1:MB_SIZE-2];

  always_ff @(posedge clk) begin
    logic [SAMPLE_W+4:0] top_total;
    logic [SAMPLE_W+4:0] left_total;
    logic signed [PLANE_W-1:0] weighted_top;
    logic signed [PLANE_W-1:0] weighted_left;
    if (start_step == 3'd4) begin
      top_total = '0;
      left_total = '0;
      weighted_top = '0;
      weighted_left = '0;
      for (int index = 0; index < MB_SIZE; index++) begin
        top_total  = top_total + (SAMPLE_W + 5)'(top_luma[index]);
        left_total = left_total + (SAMPLE_W + 5)'(left_luma[index]);
      end
      for (int index = 0; index < 8; index++) begin
        weighted_top = weighted_top + PLANE_W'(index + 1) * (PLANE_W'(top_luma[8+index]) -
            PLANE_W'((index == 7) ? corner_luma : top_luma[6-index]));
        weighted_left = weighted_left + PLANE_W'(index + 1) * (PLANE_W'(left_luma[8+index]) -
            PLANE_W'((index == 7) ? corner_luma : left_luma[6-index]));
      end
      top_sum  <= top_total;
      left_sum <= left_total;
      plane_h  <= weighted_top;
      plane_v  <= weighted_left;
      for (int component = 0; component < 2; component++) begin
        weighted_top  = '0;
        weighted_left = '0;
        for (int index = 0; index < 4; index++) begin
          weighted_top = weighted_top + PLANE_W'(index + 1) *
              (PLANE_W'(top_chroma[4+index][component]) -
               PLANE_W'((index == 3) ? corner_chroma[component] : top_chroma[2-index][component]));
          weighted_left = weighted_left + PLANE_W'(index + 1) *
              (PLANE_W'(left_chroma[4+index][component]) -
               PLANE_W'((index == 3) ? corner_chroma[component] : left_chroma[2-index][component]));
        end
        chroma_h[component] <= weighted_top;
        chroma_v[component] <= weighted_left;
      end
    end
    if (start_step == 3'd5) begin
      if (pos.avail_a && pos.avail_b) begin
        dc_luma <= SAMPLE_W'((top_sum + left_sum + (SAMPLE_W + 5)'(16)) >> 5);
      end else if (pos.avail_a) begin
        dc_luma <= SAMPLE_W'((left_sum + (SAMPLE_W + 5)'(8)) >> 4);
      end else if (pos.avail_b) begin
        dc_luma <= SAMPLE_W'((top_sum + (SAMPLE_W + 5)'(8)) >> 4);
      end else begin
        dc_luma <= 8'd128;
      end
      plane_b <= (plane_h * 5 + 32) >>> 6;
      plane_c <= (plane_v * 5 + 32) >>> 6;
      plane_a <= PLANE_W'(16) * (PLANE_W'(left_luma[MB_SIZE-1]) + PLANE_W'(top_luma[MB_SIZE-1]));
      for (int component = 0; component < 2; component++) begin
        chroma_b[component] <= ($signed(chroma_h[component]) * 34 + 32) >>> 6;
        chroma_c[component] <= ($signed(chroma_v[component]) * 34 + 32) >>> 6;
        chroma_a[component] <= PLANE_W'(16) * (PLANE_W'(left_chroma[PAIRS-1][component]) +
                                                PLANE_W'(top_chroma[PAIRS-1][component]));
      end
    end
  end

  // Horizontal plane terms of every column
  always_ff @(posedge clk) begin
    if (start_step == 3'd6) begin
      for (int x = 0; x < MB_SIZE; x++) begin
        plane_step[x] <= PLANE_W'(plane_b * PLANE_W'(x - 7));
      end
      for (int component = 0; component < 2; component++) begin
        for (int pair = 0; pair < PAIRS; pair++) begin
          chroma_step[component][pair] <= PLANE_W'(chroma_b[component] * PLANE_W'(pair - 3));
        end
      end
    end
  end

  // Chroma DC of each 4x4 block with the standard's rules for missing neighbours
  always_ff @(posedge clk) begin
    logic [SAMPLE_W+2:0] top_part;
    logic [SAMPLE_W+2:0] left_part;
    logic use_top;
    logic use_left;
    if (start_step == 3'd4) begin
      for (int component = 0; component < 2; component++) begin
        for (int block_row = 0; block_row < 2; block_row++) begin
          for (int block_column = 0; block_column < 2; block_column++) begin
            top_part  = '0;
            left_part = '0;
            for (int index = 0; index < 4; index++) begin
              top_part  = top_part + (SAMPLE_W + 3)'(top_chroma[4*block_column+index][component]);
              left_part = left_part + (SAMPLE_W + 3)'(left_chroma[4*block_row+index][component]);
            end
            if (block_row == block_column) begin
              use_top  = pos.avail_b;
              use_left = pos.avail_a;
            end else if (block_column == 1) begin
              use_top  = pos.avail_b;
              use_left = pos.avail_a && !pos.avail_b;
            end else begin
              use_left = pos.avail_a;
              use_top  = pos.avail_b && !pos.avail_a;
            end
            if (use_top && use_left) begin
              dc_chroma[component][block_row][block_column] <=
                  SAMPLE_W'((top_part + left_part + (SAMPLE_W + 3)'(4)) >> 3);
            end else if (use_left) begin
              dc_chroma[component][block_row][block_column] <=
                  SAMPLE_W'((left_part + (SAMPLE_W + 3)'(2)) >> 2);
            end else if (use_top) begin
              dc_chroma[component][block_row][block_column] <=
                  SAMPLE_W'((top_part + (SAMPLE_W + 3)'(2)) >> 2);
            end else begin
              dc_chroma[component][block_row][block_column] <= 8'd128;
            end
          end
        end
      end
    end
  end

  // Neighbours for mode decision once the start steps are done
  always_comb begin
    intra.nb_a = '{avail: pos.avail_a, kind: left_kind, mv: left_mv, edge_modes: left_modes};
    intra.nb_b = '{avail: pos.avail_b, kind: above.kind, mv: above.mv, edge_modes: above.modes};
    intra.nb_c = '{
        avail: pos.avail_c,
        kind: above_right.kind,
        mv: above_right.mv,
        edge_modes: above_right.modes
    };
    intra.nb_d = '{
        avail: pos.avail_d,
        kind: above_left.kind,
        mv: above_left.mv,
        edge_modes: above_left.modes
    };
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start || intra.mb_start) begin
      intra.nb_valid <= 1'b0;
    end else if (start_step == 3'(START_STEPS)) begin
      intra.nb_valid <= 1'b1;
    end
  end

  // Rows of a 16x16 or chroma prediction, one a cycle
  assign intra.req_ready = intra.nb_valid && !rows_active &&
      ((intra.req_kind == PRED_I4) || (!block_valid && !block_out));
  assign block_request = intra.req_valid && intra.req_ready && (intra.req_kind == PRED_I4);

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      rows_active <= 1'b0;
      rows_kind <= PRED_I16;
      rows_mode <= '0;
      rows_index <= '0;
      rows_avail <= 1'b0;
      row_base <= '0;
      chroma_row_base <= '0;
    end else if (intra.req_valid && intra.req_ready && intra.req_kind != PRED_I4) begin
      rows_active <= 1'b1;
      rows_kind <= intra.req_kind;
      rows_mode <= intra.req_mode[1:0];
      rows_index <= '0;
      row_base <= plane_a - plane_c * 7 + 16;
      chroma_row_base[0] <= chroma_a[0] - chroma_c[0] * 3 + 16;
      chroma_row_base[1] <= chroma_a[1] - chroma_c[1] * 3 + 16;
      if (intra.req_kind == PRED_I16) begin
        case (intra.req_mode[1:0])
          I16_VERTICAL: rows_avail <= pos.avail_b;
          I16_HORIZONTAL: rows_avail <= pos.avail_a;
          I16_DC: rows_avail <= 1'b1;
          default: rows_avail <= pos.avail_a && pos.avail_b && pos.avail_d;
        endcase
      end else begin
        case (intra.req_mode[1:0])
          CHROMA_DC: rows_avail <= 1'b1;
          CHROMA_HORIZONTAL: rows_avail <= pos.avail_a;
          CHROMA_VERTICAL: rows_avail <= pos.avail_b;
          default: rows_avail <= pos.avail_a && pos.avail_b && pos.avail_d;
        endcase
      end
    end else if (rows_active) begin
      rows_index <= rows_index + 4'd1;
      row_base <= row_base + plane_c;
      chroma_row_base[0] <= chroma_row_base[0] + chroma_c[0];
      chroma_row_base[1] <= chroma_row_base[1] + chroma_c[1];
      if (rows_index == ((rows_kind == PRED_I16) ? 4'(MB_SIZE - 1) : 4'(PAIRS - 1))) begin
        rows_active <= 1'b0;
      end
    end
  end

  always_comb begin
    row_pred = '0;
    if (rows_kind == PRED_I16) begin
      for (int x = 0; x < MB_SIZE; x++) begin
        case (rows_mode)
          I16_VERTICAL: row_pred[x] = top_luma[x];
          I16_HORIZONTAL: row_pred[x] = left_luma[rows_index];
          I16_DC: row_pred[x] = dc_luma;
          default: row_pred[x] = clip_plane(row_base + $signed(plane_step[x]));
        endcase
      end
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int component = 0; component < 2; component++) begin
          case (rows_mode)
            CHROMA_DC: row_pred[2*pair+component] = dc_chroma[component][rows_index[2]][pair>>2];
            CHROMA_HORIZONTAL: row_pred[2*pair+component] = left_chroma[rows_index[2:0]][component];
            CHROMA_VERTICAL: row_pred[2*pair+component] = top_chroma[pair][component];
            default:
            row_pred[2*pair+component] = clip_plane(
                $signed(chroma_row_base[component]) + $signed(chroma_step[component][pair]));
          endcase
        end
      end
    end
  end

  // Neighbours of a 4x4 block from the current macroblock or the neighbour macroblocks
  always_ff @(posedge clk) begin
    logic [3:0] x0;
    logic [3:0] y0;
    logic [3:0] index;
    index = intra.req_block;
    x0 = {block_x(index), 2'b00};
    y0 = {block_y(index), 2'b00};
    block_valid <= block_request;
    block_mode  <= intra.req_mode;
    for (int offset = 0; offset < 4; offset++) begin
      block_top[offset] <= (y0 == '0) ? top_luma[x0+4'(offset)] : current[y0-4'd1][x0+4'(offset)];
      block_left[offset] <= (x0 == '0) ? left_luma[y0+4'(offset)] : current[y0+4'(offset)][x0-4'd1];
    end
    for (int offset = 4; offset < 8; offset++) begin
      if (y0 == '0) begin
        block_top[offset] <= (x0 == 4'd12) ? above_right.luma[offset-4] : top_luma[x0+4'(offset)];
      end else begin
        block_top[offset] <= (x0 == 4'd12) ? 8'd0 : current[y0-4'd1][x0+4'(offset)];
      end
    end
    if (x0 != '0 && y0 != '0) begin
      block_corner <= current[y0-4'd1][x0-4'd1];
    end else if (y0 != '0) begin
      block_corner <= left_luma[y0-4'd1];
    end else if (x0 != '0) begin
      block_corner <= top_luma[x0-4'd1];
    end else begin
      block_corner <= corner_luma;
    end
    block_top_avail <= (y0 != '0) || pos.avail_b;
    block_left_avail <= (x0 != '0) || pos.avail_a;
    block_corner_avail <= (x0 != '0 && y0 != '0) || (x0 == '0 && y0 != '0 && pos.avail_a) ||
        (x0 != '0 && y0 == '0 && pos.avail_b) || (x0 == '0 && y0 == '0 && pos.avail_d);
    case (index)
      4'd3, 4'd7, 4'd11, 4'd13, 4'd15: block_top_right_avail <= 1'b0;
      4'd5: block_top_right_avail <= pos.avail_c;
      4'd0, 4'd1, 4'd4: block_top_right_avail <= pos.avail_b;
      default: block_top_right_avail <= 1'b1;
    endcase
  end

  sqb_enc_intra_i4 u_block (
      .clk            (clk),
      .top            (block_top),
      .left           (block_left),
      .corner         (block_corner),
      .top_avail      (block_top_avail),
      .top_right_avail(block_top_right_avail),
      .left_avail     (block_left_avail),
      .corner_avail   (block_corner_avail),
      .mode           (block_mode),
      .pred           (block_pred),
      .avail          (block_pred_avail)
  );


  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      block_out <= 1'b0;
      intra.pred_valid <= 1'b0;
      intra.pred_row <= '0;
      intra.pred_data <= '0;
      intra.pred_avail <= 1'b0;
      intra.pred_last <= 1'b0;
    end else begin
      block_out <= block_valid;
      if (block_out) begin
        intra.pred_valid <= 1'b1;
        intra.pred_row   <= '0;
        intra.pred_data  <= block_pred;
        intra.pred_avail <= block_pred_avail;
        intra.pred_last  <= 1'b1;
      end else begin
        intra.pred_valid <= rows_active;
        intra.pred_row <= rows_index;
        intra.pred_data <= row_pred;
        intra.pred_avail <= rows_avail;
        intra.pred_last <= rows_active &&
            (rows_index == ((rows_kind == PRED_I16) ? 4'(MB_SIZE - 1) : 4'(PAIRS - 1)));
      end
    end
  end
endmodule
