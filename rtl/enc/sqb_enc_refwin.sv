// Encoder reference window

module sqb_enc_refwin
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit  frame,
    sqb_enc_fetch_if.fetch fetch,
    sqb_enc_rdreq_if.fetch rd,
    sqb_enc_win_if.window  win
);
  localparam int unsigned SETS = 3;
  localparam int unsigned BANK_W = $clog2(WINDOW_BANKS);
  localparam int unsigned ROW_W = $clog2(WINDOW_DEPTH);
  localparam int unsigned SEQ_W = MB_ADDR_W;
  localparam int unsigned GROUP_W = MB_COL_W - 2;
  localparam int unsigned LUMA_SPAN = WINDOW_ABOVE + MB_SIZE + WINDOW_ABOVE + 1;
  localparam int unsigned CHROMA_SPAN = WINDOW_CHROMA_ABOVE + MB_SIZE / 2 + WINDOW_CHROMA_ABOVE + 1;
  localparam int unsigned SAMPLES_READ = 3 * MB_SIZE;
  localparam int unsigned SELECT_W = 6;
  localparam int unsigned BANK_SLOTS = 2 ** BANK_W;
  localparam int unsigned SAMPLE_SLOTS = 2 ** SELECT_W;
  localparam int unsigned COORD_W = DIM_W + 1;

  // One group of four strips as requested and landed
  typedef struct packed {
    logic [6:0] luma_rows;
    logic [6:0] luma_offset;
    logic [5:0] chroma_rows;
    logic [5:0] chroma_offset;
    logic [2:0] beats;
  } group_t;

  logic flush_n;
  logic [MB_COL_W:0] mb_cols;
  logic [MB_ROW_W:0] mb_rows;
  logic [GROUP_W:0] groups;
  logic [DIM_W:0] luma_height;
  logic [DIM_W:0] chroma_height;

  // Row strides, set up after the frame starts
  logic [AXI_AW-1:0] stride1;
  logic [AXI_AW-1:0] stride16;
  logic [AXI_AW-1:0] stride8;
  logic [AXI_AW-1:0] stride10;
  logic [AXI_AW-1:0] stride5;
  logic [1:0] setup;

  // Group being requested
  logic issue_active;
  logic issue_open;
  logic [SEQ_W-1:0] issue_seq;
  logic [GROUP_W-1:0] issue_gx;
  logic [MB_ROW_W-1:0] issue_my;
  logic [6:0] issue_row;
  group_t issue_group;
  logic [AXI_AW-1:0] row_luma;
  logic [AXI_AW-1:0] row_chroma;
  logic [AXI_AW-1:0] top_luma;
  logic [AXI_AW-1:0] top_chroma;
  logic [AXI_AW-1:0] next_top_luma;
  logic [AXI_AW-1:0] next_top_chroma;
  logic [AXI_AW-1:0] luma_addr;
  logic [AXI_AW-1:0] chroma_addr;
  logic [DIM_W:0] luma_top;
  logic [DIM_W:0] chroma_top;
  logic [DIM_W:0] luma_bottom;
  logic [DIM_W:0] chroma_bottom;
  logic set_free;
  logic last_group;
  logic group_issued;
  logic in_luma;
  logic [6:0] issue_luma_rows;
  logic [6:0] issue_last_row;
  logic [2:0] issue_beats;
  logic issue_last_group;

  // Group landing
  logic descriptor_ready;
  logic descriptor_valid;
  group_t land_group;
  logic [SEQ_W-1:0] land_seq;
  logic [1:0] land_set;
  logic [6:0] land_row;
  logic [1:0] land_col;
  logic land_done;
  logic [2:0] group_count;
  logic unused_group;
  logic [BANK_W-1:0] land_bank;
  logic [ROW_W-1:0] land_addr;

  // Groups used and released by mode decision
  logic [SEQ_W-1:0] pos_row_seq;
  logic [SEQ_W-1:0] released_seq;
  logic [SEQ_W-1:0] release_row_seq;
  logic [MB_COL_W:0] need_column;
  logic [1:0] in_flight;
  logic [1:0] retire_last;
  logic [1:0] retire_release;
  logic take_last;
  logic take_release;

  // Macroblock in stage 2 and its banks
  logic [MB_COL_W-1:0] cur_mx;
  logic [MB_ROW_W-1:0] cur_my;
  logic [BANK_W-1:0] cur_bank;
  logic [BANK_W-1:0] next_row_bank;
  logic [BANK_W-1:0] take_bank;
  logic [1:0] take_set;

  // Lookup pipeline
  logic lookup_valid;
  logic lookup_chroma;
  logic [COORD_W-1:0] lookup_first;
  logic [COORD_W-1:0] lookup_base;
  logic [COORD_W-1:0] lookup_width;
  logic [ROW_W-1:0] lookup_row;
  logic [2:0][BANK_W-1:0] lookup_bank;
  logic [WINDOW_BANKS-1:0] bank_read;
  logic bank_valid;
  logic bank_chroma;
  logic [COORD_W-1:0] bank_first;
  logic [COORD_W-1:0] bank_base;
  logic [COORD_W-1:0] bank_width;
  logic [ROW_W-1:0] bank_row;
  logic [2:0][BANK_W-1:0] bank_select;
  logic [WINDOW_BANKS-1:0][AXI_DW-1:0] bank_data;
  logic [BANK_SLOTS-1:0][AXI_DW-1:0] bank_slots;
  logic [WIN_SAMPLES-1:0][SELECT_W-1:0] select_q;
  logic [2:0][BANK_W-1:0] select_bank_q;
  logic [SAMPLES_READ-1:0][SAMPLE_W-1:0] row_samples;
  logic [SAMPLE_SLOTS-1:0][SAMPLE_W-1:0] sample_slots;

  assign flush_n = rst_n && !frame.start;
  assign mb_cols = (MB_COL_W + 1)'(frame.cfg.width >> 4);
  assign mb_rows = (MB_ROW_W + 1)'((frame.cfg.height + DIM_W'(15)) >> 4);
  assign groups = (GROUP_W + 1)'((mb_cols + (MB_COL_W + 1)'(3)) >> 2);
  assign luma_height = (DIM_W + 1)'({mb_rows, 4'd0});
  assign chroma_height = (DIM_W + 1)'({mb_rows, 3'd0});

  // Build the strides of ten and five rows from shifts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup <= '0;
    end else if (frame.start) begin
      setup <= 2'd2;
    end else if (setup != '0) begin
      setup <= setup - 2'd1;
    end
    stride1  <= frame.cfg.ref_stride;
    stride16 <= frame.cfg.ref_stride << 4;
    stride8  <= frame.cfg.ref_stride << 3;
    stride10 <= stride8 + (frame.cfg.ref_stride << 1);
    stride5  <= (frame.cfg.ref_stride << 2) + frame.cfg.ref_stride;
  end

  // Rows of the window inside the coded frame for the macroblock row being requested
  always_comb begin
    logic signed [DIM_W+1:0] luma_first;
    logic signed [DIM_W+1:0] chroma_first;
    luma_first = $signed((DIM_W + 2)'({issue_my, 4'd0})) - (DIM_W + 2)'(WINDOW_ABOVE);
    chroma_first = $signed((DIM_W + 2)'({issue_my, 3'd0})) - (DIM_W + 2)'(WINDOW_CHROMA_ABOVE);
    luma_top = (luma_first < 0) ? '0 : (DIM_W + 1)'(luma_first);
    chroma_top = (chroma_first < 0) ? '0 : (DIM_W + 1)'(chroma_first);
    luma_bottom = (DIM_W + 1)'({issue_my, 4'd0}) + (DIM_W + 1)'(LUMA_SPAN - WINDOW_ABOVE - 1);
    chroma_bottom = (DIM_W + 1)'({issue_my, 3'd0}) +
        (DIM_W + 1)'(CHROMA_SPAN - WINDOW_CHROMA_ABOVE - 1);
    if (luma_bottom >= luma_height) begin
      luma_bottom = luma_height - (DIM_W + 1)'(1);
    end
    if (chroma_bottom >= chroma_height) begin
      chroma_bottom = chroma_height - (DIM_W + 1)'(1);
    end
    issue_group.luma_rows = 7'(luma_bottom - luma_top + (DIM_W + 1)'(1));
    issue_group.chroma_rows = 6'(chroma_bottom - chroma_top + (DIM_W + 1)'(1));
    issue_group.luma_offset = 7'(luma_top + (DIM_W + 1)'(WINDOW_ABOVE) -
        (DIM_W + 1)'({issue_my, 4'd0}));
    issue_group.chroma_offset = 6'(chroma_top + (DIM_W + 1)'(WINDOW_CHROMA_ABOVE) -
        (DIM_W + 1)'({issue_my, 3'd0}));
    issue_group.beats = ((mb_cols - (MB_COL_W + 1)'({issue_gx, 2'd0})) <
        (MB_COL_W + 1)'(GROUP_MBS)) ? 3'(mb_cols - (MB_COL_W + 1)'({issue_gx, 2'd0})) :
        3'(GROUP_MBS);
  end

  // Request a group into a set that no macroblock needs, one row a burst, luma rows first. The
  // group's row counts, burst length and last flag are registered when it opens, because the
  // frame settings reach them through adds and compares that are too slow ahead of the enables.
  assign set_free = (issue_seq - released_seq) < SEQ_W'(SETS);
  assign last_group = ((GROUP_W + 1)'(issue_gx) == groups - (GROUP_W + 1)'(1));
  assign in_luma = (issue_row < issue_luma_rows);
  assign rd.req_valid = issue_active && issue_open && !frame.stop;
  assign rd.req_addr = in_luma ? luma_addr : chroma_addr;
  assign rd.req_beats = BURST_W'(issue_beats);
  assign group_issued = rd.req_valid && rd.req_ready && (issue_row == issue_last_row);

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      issue_active <= (frame.cfg.frame_type == FRAME_P) && rst_n;
      issue_open <= 1'b0;
      issue_seq <= '0;
      issue_gx <= '0;
      issue_my <= '0;
      issue_row <= '0;
      issue_luma_rows <= '0;
      issue_last_row <= '0;
      issue_beats <= '0;
      issue_last_group <= 1'b0;
      row_luma <= frame.cfg.ref_luma;
      row_chroma <= frame.cfg.ref_chroma;
      top_luma <= frame.cfg.ref_luma;
      top_chroma <= frame.cfg.ref_chroma;
      luma_addr <= '0;
      chroma_addr <= '0;
    end else if (issue_active && !issue_open) begin
      // Open a group once its set is free: first rows at the top of the window
      if (set_free && setup == '0 && descriptor_ready) begin
        issue_open <= 1'b1;
        issue_row <= '0;
        issue_luma_rows <= issue_group.luma_rows;
        issue_last_row <= issue_group.luma_rows + 7'(issue_group.chroma_rows) - 7'd1;
        issue_beats <= issue_group.beats;
        issue_last_group <= last_group;
        luma_addr <= top_luma + AXI_AW'({issue_gx, 6'd0});
        chroma_addr <= top_chroma + AXI_AW'({issue_gx, 6'd0});
      end
    end else if (rd.req_valid && rd.req_ready) begin
      issue_row <= issue_row + 7'd1;
      if (in_luma) begin
        luma_addr <= luma_addr + stride1;
      end else begin
        chroma_addr <= chroma_addr + stride1;
      end
      if (group_issued) begin
        issue_open <= 1'b0;
        issue_seq  <= issue_seq + SEQ_W'(1);
        if (issue_last_group) begin
          issue_gx <= '0;
          issue_my <= issue_my + MB_ROW_W'(1);
          issue_active <= ((MB_ROW_W + 1)'(issue_my) + (MB_ROW_W + 1)'(1) < mb_rows);
          row_luma <= row_luma + stride16;
          row_chroma <= row_chroma + stride8;
          if (issue_my != '0) begin
            top_luma   <= next_top_luma;
            top_chroma <= next_top_chroma;
          end
        end else begin
          issue_gx <= issue_gx + GROUP_W'(1);
        end
      end
    end else if (frame.stop) begin
      issue_active <= 1'b0;
    end
  end

  // Form the top row of the next window, 26 luma and 13 chroma rows above the macroblock row,
  // a cycle ahead of its use. row_luma and row_chroma change only at the end of a macroblock row,
  // and the next end is far more than a cycle away, so the subtract stays off the issue path.
  always_ff @(posedge clk) begin
    next_top_luma   <= row_luma - stride10;
    next_top_chroma <= row_chroma - stride5;
  end

  // Landing order of the requested groups
  sqb_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(4)
  ) u_groups (
      .clk      (clk),
      .rst_n    (flush_n),
      .in_valid (issue_active && !issue_open && set_free && setup == '0 && descriptor_ready),
      .in_ready (descriptor_ready),
      .in_data  (issue_group),
      .out_valid(descriptor_valid),
      .out_ready(land_done),
      .out_data (land_group),
      .count    (group_count)
  );

  assign unused_group = ^{descriptor_valid, land_group.beats, group_count};

  // Land beats: one beat a strip, luma rows after their offset, chroma rows below them
  assign land_done = rd.rsp_valid && rd.rsp_last &&
      (land_row == land_group.luma_rows + 7'(land_group.chroma_rows) - 7'd1);
  assign land_bank = BANK_W'({land_set, land_col});
  assign land_addr = (land_row < land_group.luma_rows) ?
      ROW_W'(land_group.luma_offset + land_row) :
      ROW_W'(7'(WINDOW_LUMA_ROWS) + 7'(land_group.chroma_offset) + land_row -
             land_group.luma_rows);

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      land_seq <= '0;
      land_set <= '0;
      land_row <= '0;
      land_col <= '0;
    end else if (rd.rsp_valid) begin
      land_col <= land_col + 2'd1;
      if (rd.rsp_last) begin
        land_col <= '0;
        land_row <= land_row + 7'd1;
      end
      if (land_done) begin
        land_row <= '0;
        land_seq <= land_seq + SEQ_W'(1);
        land_set <= (land_set == 2'(SETS - 1)) ? 2'd0 : land_set + 2'd1;
      end
    end
  end

  // A macroblock needs the group of column mx + 3, cut at the last column
  assign need_column = ((MB_COL_W + 1)'(fetch.pos.mx) + (MB_COL_W + 1)'(3) >= mb_cols) ?
      mb_cols - (MB_COL_W + 1)'(1) : (MB_COL_W + 1)'(fetch.pos.mx) + (MB_COL_W + 1)'(3);
  assign fetch.present = (frame.cfg.frame_type != FRAME_P) ||
      ((land_seq - pos_row_seq) > SEQ_W'(need_column >> 2));

  // Column mx releases group (mx - 6) / 4 of its row, and the last column the rest of the row
  assign take_last = ((MB_COL_W + 1)'(fetch.pos.mx) == mb_cols - (MB_COL_W + 1)'(1));
  assign take_release = (fetch.pos.mx >= MB_COL_W'(6)) && (fetch.pos.mx[1:0] == 2'd2);

  // Bank of the strip of the macroblock taken; a row's first strip starts the set after the
  // previous row's last one
  assign take_bank = (fetch.pos.mx == '0) ? next_row_bank :
      ((cur_bank == BANK_W'(WINDOW_BANKS - 1)) ? '0 : cur_bank + BANK_W'(1));
  assign take_set = take_bank[BANK_W-1:2];

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      pos_row_seq <= '0;
      released_seq <= '0;
      release_row_seq <= '0;
      in_flight <= '0;
      retire_last <= '0;
      retire_release <= '0;
      cur_mx <= '0;
      cur_my <= '0;
      cur_bank <= '0;
      next_row_bank <= '0;
    end else begin
      if (fetch.take) begin
        cur_mx   <= fetch.pos.mx;
        cur_my   <= fetch.pos.my;
        cur_bank <= take_bank;
        if (take_last) begin
          pos_row_seq   <= pos_row_seq + SEQ_W'(groups);
          next_row_bank <= {(take_set == 2'(SETS - 1)) ? 2'd0 : take_set + 2'd1, 2'b00};
        end
      end

      // Oldest macroblock in stage 2 first
      case ({
        fetch.take, fetch.retire
      })
        2'b10: begin
          retire_last[in_flight[0]] <= take_last;
          retire_release[in_flight[0]] <= take_release;
          in_flight <= {in_flight[0], 1'b1};
        end
        2'b01: begin
          retire_last <= {1'b0, retire_last[1]};
          retire_release <= {1'b0, retire_release[1]};
          in_flight <= {1'b0, in_flight[1]};
        end
        2'b11: begin
          if (in_flight[1]) begin
            retire_last <= {take_last, retire_last[1]};
            retire_release <= {take_release, retire_release[1]};
          end else begin
            retire_last <= {1'b0, take_last};
            retire_release <= {1'b0, take_release};
          end
        end
        default: ;
      endcase

      if (fetch.retire && retire_last[0]) begin
        released_seq <= release_row_seq + SEQ_W'(groups);
        release_row_seq <= release_row_seq + SEQ_W'(groups);
      end else if (fetch.retire && retire_release[0]) begin
        released_seq <= released_seq + SEQ_W'(1);
      end
    end
  end

  // Lookup, first cycle: clamp the run and the row to the coded frame, pick three strips
  always_ff @(posedge clk) begin
    logic signed [COORD_W:0] first;
    logic signed [COORD_W:0] row;
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
    width = win.req_chroma ? COORD_W'(frame.cfg.width >> 1) : COORD_W'(frame.cfg.width);
    height = win.req_chroma ? COORD_W'(chroma_height) : COORD_W'(luma_height);
    first = (COORD_W + 1)'(win.req_x);
    row = (COORD_W + 1)'(win.req_y);
    if (first < 0) begin
      first = '0;
    end
    if (first >= $signed({1'b0, width})) begin
      first = $signed({1'b0, width}) - (COORD_W + 1)'(1);
    end
    if (row < 0) begin
      row = '0;
    end
    if (row >= $signed({1'b0, height})) begin
      row = $signed({1'b0, height}) - (COORD_W + 1)'(1);
    end
    lookup_valid  <= win.req_valid && rst_n;
    lookup_chroma <= win.req_chroma;
    lookup_first  <= COORD_W'(first);
    lookup_base   <= COORD_W'(win.req_x);
    lookup_width  <= width;
    if (win.req_chroma) begin
      lookup_row <= ROW_W'(COORD_W'(row) + COORD_W'(WINDOW_LUMA_ROWS + WINDOW_CHROMA_ABOVE) -
                           COORD_W'({cur_my, 3'd0}));
    end else begin
      lookup_row <= ROW_W'(COORD_W'(row) + COORD_W'(WINDOW_ABOVE) - COORD_W'({cur_my, 4'd0}));
    end
  end

  // Banks of the three strips from the first clamped column on; chroma holds eight pairs a strip
  always_comb begin
    logic signed [MB_COL_W+2:0] delta;
    logic [MB_COL_W+2:0] strip;
    strip = lookup_chroma ? (MB_COL_W + 3)'(lookup_first >> 3) : (MB_COL_W + 3)'(lookup_first >> 4);
    for (int index = 0; index < 3; index++) begin
      delta = $signed((MB_COL_W + 3)'(cur_bank)) + $signed(strip) + (MB_COL_W + 3)'(index) -
          $signed((MB_COL_W + 3)'(cur_mx));
      if (delta < 0) begin
        delta = delta + (MB_COL_W + 3)'(WINDOW_BANKS);
      end
      if (delta >= (MB_COL_W + 3)'(WINDOW_BANKS)) begin
        delta = delta - (MB_COL_W + 3)'(WINDOW_BANKS);
      end
      lookup_bank[index] = BANK_W'(delta);
    end
  end

  // Second cycle: register the banks and the lookup, so that the bank enables start at flops
  always_ff @(posedge clk) begin
    bank_valid <= lookup_valid && rst_n;
    bank_chroma <= lookup_chroma;
    bank_first <= lookup_first;
    bank_base <= lookup_base;
    bank_width <= lookup_width;
    bank_row <= lookup_row;
    bank_select <= lookup_bank;
  end

  always_comb begin
    bank_read = '0;
    if (bank_valid) begin
      for (int index = 0; index < 3; index++) begin
        bank_read[bank_select[index]] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < WINDOW_BANKS; bank++) begin : g_bank
    sqb_ram_1p #(
        .DEPTH(WINDOW_DEPTH),
        .WIDTH(AXI_DW)
    ) u_bank (
        .clk   (clk),
        .enable(bank_read[bank] || (rd.rsp_valid && land_bank == BANK_W'(bank))),
        .write (rd.rsp_valid && land_bank == BANK_W'(bank)),
        .addr  ((rd.rsp_valid && land_bank == BANK_W'(bank)) ? land_addr : bank_row),
        .wdata (rd.rsp_data),
        .rdata (bank_data[bank])
    );
  end

  // Note each sample's index into the three strips read; chroma samples alternate Cb and Cr
  always_ff @(posedge clk) begin
    logic signed [COORD_W:0] column;
    logic [COORD_W-1:0] strip_start;
    strip_start = bank_chroma ? ((bank_first >> 3) << 3) : ((bank_first >> 4) << 4);
    for (int index = 0; index < WIN_SAMPLES; index++) begin
      column = $signed({bank_base[COORD_W-1], bank_base}) +
          (bank_chroma ? (COORD_W + 1)'(index >> 1) : (COORD_W + 1)'(index));
      if (column < 0) begin
        column = '0;
      end
      if (column >= $signed({1'b0, bank_width})) begin
        column = $signed({1'b0, bank_width}) - (COORD_W + 1)'(1);
      end
      if (bank_chroma) begin
        select_q[index] <= SELECT_W'(((COORD_W'(column) - strip_start) << 1) + COORD_W'(index % 2));
      end else begin
        select_q[index] <= SELECT_W'(COORD_W'(column) - strip_start);
      end
    end
    select_bank_q <= bank_select;
  end

  // Last cycle: pick each sample from the strips read. Both selects cover the whole range of
  // their index with zero rows past the banks and samples, so that no read passes an array end.
  assign bank_slots = (BANK_SLOTS * AXI_DW)'(bank_data);

  always_comb begin
    for (int index = 0; index < 3; index++) begin
      row_samples[index*MB_SIZE+:MB_SIZE] = bank_slots[select_bank_q[index]];
    end
  end

  assign sample_slots = (SAMPLE_SLOTS * SAMPLE_W)'(row_samples);

  always_ff @(posedge clk) begin
    for (int index = 0; index < WIN_SAMPLES; index++) begin
      win.rsp_data[index*SAMPLE_W+:SAMPLE_W] <= sample_slots[select_q[index]];
    end
  end
endmodule
