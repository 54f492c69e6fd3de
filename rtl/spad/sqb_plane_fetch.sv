// Plane window fetch

module sqb_plane_fetch
  import sqb_pkg::*;
#(
    parameter int unsigned WIN_BUFFERS = 3,
    localparam int unsigned KERNEL_MAX = 5,
    localparam int unsigned WIN_COLS = 2 * (SEGS - 1) + KERNEL_MAX,
    localparam int unsigned FETCH_WORDS = (WIN_COLS + 6) / 4,
    localparam int unsigned BUF_W = $clog2(WIN_BUFFERS),
    localparam int unsigned HELD_W = $clog2(WIN_BUFFERS + 1),
    localparam int unsigned SEQ_W = 16,
    localparam int unsigned COORD_W = DIM_W + 2,
    localparam int unsigned RING_SLOTS = LUMA_RING_ROWS
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SEQ_W-1:0] rows_done,
    input logic release_buffer,
    output logic built,
    output logic [SUB_BANKS-1:0] read_enable,
    output logic [SUB_BANKS-1:0][LINE_W-1:0] read_line,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] read_data,
    output logic row_valid,
    output logic [BUF_W-1:0] row_buffer,
    output logic [2:0] row_dy,
    output logic [WIN_COLS-1:0][7:0] row_bytes,
    output logic tile_done,
    output logic [SEQ_W-1:0] luma_rows,
    output logic [SEQ_W:0] release_limit,
    output logic release_all,
    output logic busy
);
  localparam int unsigned RELEASE_DELAY = 8;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_ROWS
  } walk_state_e;

  // Ring slot bases
  logic [RING_SLOTS-1:0][LIN_W-1:0] slot_base;
  logic [5:0] build_index;
  logic [LIN_W-1:0] build_base;

  // Walker, current tile
  walk_state_e state;
  logic [GRP_W-1:0] pass;
  logic [DIM_W-1:0] oy;
  logic [DIM_W-1:0] tile;
  logic signed [COORD_W-1:0] iy0;
  logic signed [COORD_W-1:0] x0;
  logic [SEQ_W-1:0] pass_base;
  logic [SEQ_W-1:0] pass_end;
  logic [SEQ_W-1:0] need_raw;
  logic [2:0] dy;
  logic [BUF_W-1:0] write_buffer;
  logic [HELD_W-1:0] held;
  logic rows_ok;
  logic go;
  logic last_dy;
  logic walk_done;
  logic [SEQ_W-1:0] need_now;

  // Layer constants
  logic [DIM_W-1:0] last_tile;
  logic [DIM_W-1:0] last_row;
  logic [GRP_W-1:0] last_pass;
  logic [SEQ_W-1:0] first_raw;
  logic [SEQ_W-1:0] first_need;
  logic [SEQ_W-1:0] start_need;

  // Walker position flags and sums, one cycle behind the position
  logic tile_end;
  logic row_end;
  logic pass_final;
  logic [SEQ_W-1:0] step_need_raw;
  logic [SEQ_W-1:0] wrap_need_raw;
  logic [SEQ_W-1:0] wrap_need;
  logic [SEQ_W-1:0] wrap_pass_end;

  // Walker, next tile
  logic [GRP_W-1:0] next_pass;
  logic [DIM_W-1:0] next_oy;
  logic [DIM_W-1:0] next_tile;
  logic signed [COORD_W-1:0] next_iy0;
  logic signed [COORD_W-1:0] next_x0;
  logic [SEQ_W-1:0] next_pass_base;
  logic [SEQ_W-1:0] next_pass_end;
  logic [SEQ_W-1:0] next_need_raw;
  logic next_done;
  logic [SEQ_W-1:0] need_next;
  logic [SEQ_W-1:0] need_check;
  logic [COORD_W-1:0] tile_step;

  // Row read pipeline
  logic p1_valid;
  logic p1_last;
  logic [BUF_W-1:0] p1_buffer;
  logic [2:0] p1_dy;
  logic signed [COORD_W-1:0] p1_iy;
  logic signed [COORD_W-1:0] p1_x0;
  logic [4:0] p1_pass_slot;
  logic [SEQ_W-1:0] p1_need;

  logic p2_valid;
  logic p2_last;
  logic [BUF_W-1:0] p2_buffer;
  logic [2:0] p2_dy;
  logic p2_row_in;
  logic [4:0] p2_slot;
  logic [1:0] p2_offset;
  logic signed [COORD_W-1:0] p2_word;
  logic signed [COORD_W-1:0] p2_col_end;
  logic signed [COORD_W-1:0] p2_col_start;
  logic [SEQ_W-1:0] p2_need;

  logic p3_valid;
  logic p3_last;
  logic [BUF_W-1:0] p3_buffer;
  logic [2:0] p3_dy;
  logic [LIN_W-1:0] p3_base;
  logic [FETCH_WORDS-1:0] p3_word_ok;
  logic [FETCH_WORDS-1:0][LIN_W-1:0] p3_word;
  logic [1:0] p3_offset;
  logic signed [COORD_W-1:0] p3_col_end;
  logic signed [COORD_W-1:0] p3_col_start;

  logic p4_valid;
  logic p4_last;
  logic [BUF_W-1:0] p4_buffer;
  logic [2:0] p4_dy;
  logic [FETCH_WORDS-1:0] p4_word_ok;
  logic [FETCH_WORDS-1:0][2:0] p4_sub_bank;
  logic [1:0] p4_offset;
  logic signed [COORD_W-1:0] p4_col_end;
  logic signed [COORD_W-1:0] p4_col_start;
  logic [FETCH_WORDS-1:0][LIN_W-1:0] p3_linear;

  logic p5_valid;
  logic p5_last;
  logic [BUF_W-1:0] p5_buffer;
  logic [2:0] p5_dy;
  logic [FETCH_WORDS-1:0] p5_word_ok;
  logic [FETCH_WORDS-1:0][2:0] p5_sub_bank;
  logic [1:0] p5_offset;
  logic signed [COORD_W-1:0] p5_col_end;
  logic signed [COORD_W-1:0] p5_col_start;

  logic p6_valid;
  logic p6_last;
  logic [BUF_W-1:0] p6_buffer;
  logic [2:0] p6_dy;
  logic [FETCH_WORDS-1:0][WORD_BITS-1:0] p6_words;
  logic [1:0] p6_offset;
  logic signed [COORD_W-1:0] p6_col_end;
  logic signed [COORD_W-1:0] p6_col_start;
  logic [FETCH_WORDS*4-1:0][7:0] p6_bytes;

  logic [RELEASE_DELAY-2:0][SEQ_W-1:0] release_pipe;
  logic [RELEASE_DELAY-1:0] release_all_pipe;
  logic [SEQ_W-1:0] release_now;
  logic [DIM_W-1:0] row_words;

  // Build the slot base table, one slot per cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      build_index <= 6'd32;
      build_base <= '0;
      built <= 1'b0;
    end else if (start) begin
      build_index <= '0;
      build_base <= '0;
      built <= 1'b0;
    end else if (build_index != 6'd32) begin
      build_base <= build_base + LIN_W'(cfg.ring_pitch);
      build_index <= build_index + 6'd1;
      built <= (build_index == 6'd31);
    end
  end

  always_ff @(posedge clk) begin
    if (build_index != 6'd32) begin
      slot_base[build_index[4:0]] <= build_base;
    end
  end

  // Register the layer constants, which cfg holds for the whole layer
  assign first_raw  = SEQ_W'(cfg.k) - SEQ_W'(cfg.pad);
  assign start_need = (first_raw < SEQ_W'(cfg.in_h)) ? first_raw : SEQ_W'(cfg.in_h);

  always_ff @(posedge clk) begin
    last_tile  <= (cfg.conv_w - DIM_W'(1)) >> $clog2(SEGS);
    last_row   <= cfg.conv_h - DIM_W'(1);
    last_pass  <= cfg.groups - GRP_W'(1);
    first_need <= start_need;
  end

  // Precompute the next tile while the rows of this one are read
  always_ff @(posedge clk) begin
    tile_end <= (tile == last_tile);
    row_end <= (oy == last_row);
    pass_final <= (pass == last_pass);
    step_need_raw <= need_raw + SEQ_W'(cfg.s);
    wrap_need_raw <= pass_end + first_raw;
    wrap_need <= pass_end + first_need;
    wrap_pass_end <= pass_end + SEQ_W'(cfg.in_h);
  end

  // Step to the next tile in issue order
  assign tile_step = (cfg.s == 2'd2) ? COORD_W'(2 * SEGS) : COORD_W'(SEGS);
  assign last_dy = (dy == cfg.k - 3'd1);
  assign go = (state == WALK_WAIT) && built && rows_ok && (held < HELD_W'(WIN_BUFFERS));

  always_comb begin
    next_pass = pass;
    next_oy = oy;
    next_tile = tile + DIM_W'(1);
    next_iy0 = iy0;
    next_x0 = x0 + tile_step;
    next_pass_base = pass_base;
    next_pass_end = pass_end;
    next_need_raw = need_raw;
    next_done = 1'b0;
    if (tile_end) begin
      next_tile = '0;
      next_x0   = -COORD_W'(cfg.pad);
      if (row_end) begin
        next_oy = '0;
        next_iy0 = -COORD_W'(cfg.pad);
        next_pass = pass + GRP_W'(1);
        next_pass_base = pass_end;
        next_pass_end = wrap_pass_end;
        next_need_raw = wrap_need_raw;
        next_done = pass_final;
      end else begin
        next_oy = oy + DIM_W'(1);
        next_iy0 = iy0 + COORD_W'(cfg.s);
        next_need_raw = step_need_raw;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= WALK_IDLE;
      pass <= '0;
      tile <= '0;
      iy0 <= '0;
      x0 <= '0;
      pass_base <= '0;
      pass_end <= '0;
      need_now <= '0;
      dy <= '0;
      write_buffer <= '0;
      walk_done <= 1'b0;
    end else if (start) begin
      state <= (cfg.mode == MODE_PLANE) ? WALK_WAIT : WALK_IDLE;
      pass <= '0;
      tile <= '0;
      iy0 <= -COORD_W'(cfg.pad);
      x0 <= -COORD_W'(cfg.pad);
      pass_base <= '0;
      pass_end <= SEQ_W'(cfg.in_h);
      need_now <= start_need;
      dy <= '0;
      write_buffer <= '0;
      walk_done <= (cfg.mode != MODE_PLANE);
    end else begin
      if (state == WALK_WAIT) begin
        if (go) begin
          state <= WALK_ROWS;
          dy <= 3'd1;
          write_buffer <= (write_buffer == BUF_W'(WIN_BUFFERS - 1)) ? '0 : write_buffer + 1'b1;
        end
      end else if (state == WALK_ROWS) begin
        dy <= dy + 3'd1;
        if (last_dy) begin
          dy <= '0;
          pass <= next_pass;
          tile <= next_tile;
          iy0 <= next_iy0;
          x0 <= next_x0;
          pass_base <= next_pass_base;
          pass_end <= next_pass_end;
          need_now <= need_next;
          walk_done <= next_done;
          state <= next_done ? WALK_IDLE : WALK_WAIT;
        end
      end else begin
        state <= WALK_IDLE;
        dy <= '0;
      end
    end
  end

  // Step the output row and its first input row with the walker
  // Keep both off the reset and flush, which reach them late from the soft reset. Every use
  // follows the start that loads them.
  always_ff @(posedge clk) begin
    if (start) begin
      oy <= '0;
      need_raw <= first_raw;
    end else if (state == WALK_ROWS && last_dy) begin
      oy <= next_oy;
      need_raw <= next_need_raw;
    end
  end

  // Find the rows the next tile needs
  // The value settles two cycles after the walker moves. It is first used in the last row cycle
  // of the tile, which comes at least two cycles later because the kernel is 3 or 5.
  always_ff @(posedge clk) begin
    if (!tile_end) begin
      need_next <= need_now;
    end else if (row_end) begin
      need_next <= wrap_need;
    end else begin
      need_next <= (step_need_raw < pass_end) ? step_need_raw : pass_end;
    end
  end

  // Check the rows of the tile being started or the one after it
  assign need_check = (state == WALK_ROWS) ? need_next : need_now;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      rows_ok <= 1'b0;
    end else begin
      rows_ok <= (rows_done >= need_check) && !(state == WALK_ROWS && last_dy && next_done);
    end
  end

  // Count window buffers in use
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(go) - HELD_W'(release_buffer);
    end
  end

  // Issue one ring row per cycle
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= go || (state == WALK_ROWS);
    end
  end

  always_ff @(posedge clk) begin
    p1_buffer <= (state == WALK_WAIT) ? write_buffer :
        ((write_buffer == '0) ? BUF_W'(WIN_BUFFERS - 1) : write_buffer - 1'b1);
    p1_dy <= (state == WALK_WAIT) ? 3'd0 : dy;
    p1_last <= (state == WALK_ROWS) && last_dy;
    p1_iy <= iy0 + ((state == WALK_WAIT) ? '0 : COORD_W'(dy));
    p1_x0 <= x0;
    p1_pass_slot <= pass_base[4:0];
    p1_need <= need_now;
  end

  // Find the ring slot and the words of the row
  assign row_words = (cfg.in_w + DIM_W'(3)) >> 2;

  always_ff @(posedge clk) begin
    p2_buffer <= p1_buffer;
    p2_dy <= p1_dy;
    p2_last <= p1_last;
    p2_row_in <= !p1_iy[COORD_W-1] && (p1_iy < COORD_W'(cfg.in_h));
    p2_slot <= p1_pass_slot + p1_iy[4:0];
    p2_offset <= p1_x0[1:0];
    p2_word <= p1_x0 >>> 2;
    p2_col_start <= -p1_x0;
    p2_col_end <= COORD_W'(cfg.in_w) - p1_x0;
    p2_need <= p1_need;
  end

  always_ff @(posedge clk) begin
    p3_buffer <= p2_buffer;
    p3_dy <= p2_dy;
    p3_last <= p2_last;
    p3_base <= slot_base[p2_slot];
    p3_offset <= p2_offset;
    p3_col_start <= p2_col_start;
    p3_col_end <= p2_col_end;
    for (int w = 0; w < FETCH_WORDS; w++) begin
      p3_word[w] <= LIN_W'(p2_word + COORD_W'(w));
      p3_word_ok[w] <= p2_row_in && (p2_word + COORD_W'(w) >= 0)
          && (p2_word + COORD_W'(w) < COORD_W'(row_words));
    end
  end

  // Place the row words on the sub-banks
  always_comb begin
    for (int w = 0; w < FETCH_WORDS; w++) begin
      p3_linear[w] = p3_base + p3_word[w];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_enable <= '0;
    end else begin
      for (int i = 0; i < SUB_BANKS; i++) begin
        read_enable[i] <= 1'b0;
        for (int w = 0; w < FETCH_WORDS; w++) begin
          if (p3_valid && p3_word_ok[w] && p3_linear[w][2:0] == 3'(i)) begin
            read_enable[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      read_line[i] <= '0;
      for (int w = 0; w < FETCH_WORDS; w++) begin
        if (p3_word_ok[w] && p3_linear[w][2:0] == 3'(i)) begin
          read_line[i] <= map_line(p3_linear[w]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    p4_buffer <= p3_buffer;
    p4_dy <= p3_dy;
    p4_last <= p3_last;
    p4_offset <= p3_offset;
    p4_col_start <= p3_col_start;
    p4_col_end <= p3_col_end;
    p4_word_ok <= p3_word_ok;
    for (int w = 0; w < FETCH_WORDS; w++) begin
      p4_sub_bank[w] <= p3_linear[w][2:0];
    end
  end

  // Carry the placement across the read
  always_ff @(posedge clk) begin
    p5_buffer <= p4_buffer;
    p5_dy <= p4_dy;
    p5_last <= p4_last;
    p5_offset <= p4_offset;
    p5_col_start <= p4_col_start;
    p5_col_end <= p4_col_end;
    p5_word_ok <= p4_word_ok;
    p5_sub_bank <= p4_sub_bank;
  end

  // Collect the read words
  always_ff @(posedge clk) begin
    p6_buffer <= p5_buffer;
    p6_dy <= p5_dy;
    p6_last <= p5_last;
    p6_offset <= p5_offset;
    p6_col_start <= p5_col_start;
    p6_col_end <= p5_col_end;
    for (int w = 0; w < FETCH_WORDS; w++) begin
      p6_words[w] <= p5_word_ok[w] ? read_data[p5_sub_bank[w]] : '0;
    end
  end

  // Shift to the window start and zero columns outside the frame
  assign p6_bytes = p6_words;

  always_ff @(posedge clk) begin
    row_buffer <= p6_buffer;
    row_dy <= p6_dy;
    for (int c = 0; c < WIN_COLS; c++) begin
      if (COORD_W'(c) >= p6_col_start && COORD_W'(c) < p6_col_end) begin
        row_bytes[c] <= p6_bytes[c+int'(p6_offset)];
      end else begin
        row_bytes[c] <= '0;
      end
    end
  end

  // Advance the valid chain and report finished windows
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p2_valid  <= 1'b0;
      p3_valid  <= 1'b0;
      p4_valid  <= 1'b0;
      p5_valid  <= 1'b0;
      p6_valid  <= 1'b0;
      row_valid <= 1'b0;
      tile_done <= 1'b0;
    end else begin
      p2_valid  <= p1_valid;
      p3_valid  <= p2_valid;
      p4_valid  <= p3_valid;
      p5_valid  <= p4_valid;
      p6_valid  <= p5_valid;
      row_valid <= p6_valid;
      tile_done <= p6_valid && p6_last;
    end
  end

  // Report the rows of a tile once its last row read is under way
  // The count moves four cycles before the window is complete. An issue that sees it reaches the
  // window read six cycles later, after the last row is stored, and the row start no longer waits.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      luma_rows <= '0;
    end else if (p2_valid && p2_last) begin
      luma_rows <= p2_need;
    end
  end

  // Free ring rows behind the walker once its reads have left
  assign release_now = pass_base + (iy0[COORD_W-1] ? '0 : SEQ_W'(iy0));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      release_pipe <= '0;
      release_all_pipe <= '0;
      release_limit <= (SEQ_W + 1)'(RING_SLOTS);
    end else begin
      release_pipe <= {release_pipe[RELEASE_DELAY-3:0], release_now};
      release_all_pipe <= {release_all_pipe[RELEASE_DELAY-2:0], walk_done};
      release_limit <= {1'b0, release_pipe[RELEASE_DELAY-2]} + (SEQ_W + 1)'(RING_SLOTS);
    end
  end

  assign release_all = release_all_pipe[RELEASE_DELAY-1];

  assign busy = (state == WALK_ROWS) || p1_valid || p2_valid || p3_valid || p4_valid || p5_valid
      || p6_valid || row_valid;
endmodule
