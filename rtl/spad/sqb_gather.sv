// Binary window gather

module sqb_gather
  import sqb_pkg::*;
#(
    localparam int unsigned ENTRIES = MAX_CHUNKS * VEC_WORDS,
    localparam int unsigned COORD_W = DIM_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ENTRIES-1:0][2:0] tap_dy,
    input logic [ENTRIES-1:0][2:0] tap_dx,
    input logic [ENTRIES-1:0][LIN_W-1:0] tap_off,
    input logic issue_valid,
    input issue_t issue_cmd,
    output logic [SUB_BANKS-1:0] read_enable,
    output logic [SUB_BANKS-1:0][LINE_W-1:0] read_line,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] read_data,
    output logic busy,
    output logic out_valid,
    output issue_t out_cmd,
    output logic [VEC_BITS-1:0] out_data,
    output logic [VEC_WORDS-1:0] out_live,
    output logic [VW_W-1:0] out_live_count
);
  logic binary_mode;

  // Stage 1: issue register
  logic s1_valid;
  issue_t s1_cmd;

  // Stage 2: taps and bases
  logic s2_valid;
  issue_t s2_cmd;
  logic [VEC_WORDS-1:0][2:0] s2_dy;
  logic [VEC_WORDS-1:0][2:0] s2_dx;
  logic [VEC_WORDS-1:0][LIN_W-1:0] s2_off;
  logic [VEC_WORDS-1:0] s2_inside;
  logic signed [COORD_W-1:0] s2_iy;
  logic signed [COORD_W-1:0] s2_ix;
  logic [DIM_W-1:0] row_oy;
  logic [DIM_W-1:0] col_ox;
  logic [LIN_W-1:0] row_base;
  logic [LIN_W-1:0] col_base;
  logic [LIN_W-1:0] row_init;
  logic [LIN_W-1:0] row_step;
  logic [LIN_W-1:0] col_init;
  logic [LIN_W-1:0] col_step;
  logic [VEC_WORDS-1:0][2:0] chunk_dy;
  logic [VEC_WORDS-1:0][2:0] chunk_dx;
  logic [VEC_WORDS-1:0][LIN_W-1:0] chunk_off;

  // Stage 3: pixel base and tap coordinates
  logic s3_valid;
  issue_t s3_cmd;
  logic [LIN_W-1:0] s3_base;
  logic [VEC_WORDS-1:0][LIN_W-1:0] s3_off;
  logic [VEC_WORDS-1:0] s3_inside;
  logic [VEC_WORDS-1:0][COORD_W-1:0] s3_iy;
  logic [VEC_WORDS-1:0][COORD_W-1:0] s3_ix;

  // Stage 4: linear words and live mask
  logic s4_valid;
  issue_t s4_cmd;
  logic [VEC_WORDS-1:0][LIN_W-1:0] s4_linear;
  logic [VEC_WORDS-1:0][2:0] s4_column;
  logic [VEC_WORDS-1:0] s4_live;
  logic [VEC_WORDS-1:0][2:0] s4_sub_bank;

  // Stage 5: sub-bank reads
  logic s5_valid;
  issue_t s5_cmd;
  logic [VEC_WORDS-1:0][2:0] s5_sub_bank;
  logic [VEC_WORDS-1:0] s5_live;
  logic [VW_W-1:0] s5_count;

  // Stage 6: read data
  logic s6_valid;
  issue_t s6_cmd;
  logic [VEC_WORDS-1:0][2:0] s6_sub_bank;
  logic [VEC_WORDS-1:0] s6_live;
  logic [VW_W-1:0] s6_count;

  // Stage 7: aligned chunk
  logic s7_valid;
  issue_t s7_cmd;
  logic [VEC_WORDS-1:0][WORD_BITS-1:0] s7_words;
  logic [VEC_WORDS-1:0] s7_live;
  logic [VW_W-1:0] s7_count;

  assign binary_mode = (cfg.mode != MODE_PLANE);

  // Register the issue command
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid && binary_mode;
    end
  end

  always_ff @(posedge clk) begin
    s1_cmd <= issue_cmd;
  end

  // Precompute the base steps from the layer context
  always_ff @(posedge clk) begin
    row_step <= (cfg.s == 2'd2) ? LIN_W'(cfg.in_pitch << 1) : LIN_W'(cfg.in_pitch);
    col_step <= (cfg.s == 2'd2) ? LIN_W'({cfg.gin, 1'b0}) : LIN_W'(cfg.gin);
    row_init <= '0 - ((cfg.pad == 2'd2) ? LIN_W'(cfg.in_pitch << 1) :
                      (cfg.pad == 2'd1) ? LIN_W'(cfg.in_pitch) : '0);
    col_init <= '0 - ((cfg.pad == 2'd2) ? LIN_W'({cfg.gin, 1'b0}) :
                      (cfg.pad == 2'd1) ? LIN_W'(cfg.gin) : '0);
  end

  // Track the row and column bases incrementally
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_oy   <= '0;
      col_ox   <= '0;
      row_base <= '0;
      col_base <= '0;
    end else if (s1_valid) begin
      row_oy <= s1_cmd.oy;
      col_ox <= s1_cmd.ox;
      if (s1_cmd.oy == '0) begin
        row_base <= row_init;
      end else if (s1_cmd.oy != row_oy) begin
        row_base <= row_base + row_step;
      end
      if (s1_cmd.ox == '0) begin
        col_base <= col_init;
      end else if (s1_cmd.ox != col_ox) begin
        col_base <= col_base + col_step;
      end
    end
  end

  // Select the taps of the chunk
  // A chunk number past the table reads zero taps, which the window mask leaves dead.
  always_comb begin
    chunk_dy  = '0;
    chunk_dx  = '0;
    chunk_off = '0;
    for (int c = 0; c < MAX_CHUNKS; c++) begin
      if (s1_cmd.chunk == CHUNK_W'(c)) begin
        chunk_dy  = tap_dy[c*VEC_WORDS+:VEC_WORDS];
        chunk_dx  = tap_dx[c*VEC_WORDS+:VEC_WORDS];
        chunk_off = tap_off[c*VEC_WORDS+:VEC_WORDS];
      end
    end
  end

  always_ff @(posedge clk) begin
    s2_cmd <= s1_cmd;
    s2_iy  <= COORD_W'((cfg.s == 2'd2) ? {s1_cmd.oy, 1'b0} : s1_cmd.oy) - COORD_W'(cfg.pad);
    s2_ix  <= COORD_W'((cfg.s == 2'd2) ? {s1_cmd.ox, 1'b0} : s1_cmd.ox) - COORD_W'(cfg.pad);
    s2_dy  <= chunk_dy;
    s2_dx  <= chunk_dx;
    s2_off <= chunk_off;
    for (int w = 0; w < VEC_WORDS; w++) begin
      s2_inside[w] <= (7'(s1_cmd.chunk * VEC_WORDS + w) < cfg.window_words);
    end
  end

  // Add the pixel base and the tap coordinates
  always_ff @(posedge clk) begin
    s3_cmd <= s2_cmd;
    s3_base <= row_base + col_base;
    s3_off <= s2_off;
    s3_inside <= s2_inside;
    for (int w = 0; w < VEC_WORDS; w++) begin
      s3_iy[w] <= s2_iy + COORD_W'(s2_dy[w]);
      s3_ix[w] <= s2_ix + COORD_W'(s2_dx[w]);
    end
  end

  // Form linear words and mask taps outside the frame
  always_ff @(posedge clk) begin
    s4_cmd <= s3_cmd;
    for (int w = 0; w < VEC_WORDS; w++) begin
      s4_linear[w] <= s3_base + s3_off[w];
      s4_column[w] <= s3_ix[w][2:0];
      s4_live[w] <= s3_inside[w] && !s3_iy[w][COORD_W-1] && !s3_ix[w][COORD_W-1]
          && (s3_iy[w] < COORD_W'(cfg.in_h)) && (s3_ix[w] < COORD_W'(cfg.in_w));
    end
  end

  // Place each word on its sub-bank
  always_comb begin
    for (int w = 0; w < VEC_WORDS; w++) begin
      s4_sub_bank[w] = map_sub_bank(s4_linear[w], cfg.gin, DIM_W'(s4_column[w]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_enable <= '0;
    end else begin
      for (int i = 0; i < SUB_BANKS; i++) begin
        read_enable[i] <= 1'b0;
        for (int w = 0; w < VEC_WORDS; w++) begin
          if (s4_valid && s4_live[w] && s4_sub_bank[w] == 3'(i)) begin
            read_enable[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      read_line[i] <= '0;
      for (int w = 0; w < VEC_WORDS; w++) begin
        if (s4_live[w] && s4_sub_bank[w] == 3'(i)) begin
          read_line[i] <= map_line(s4_linear[w]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s5_cmd <= s4_cmd;
    s5_sub_bank <= s4_sub_bank;
    s5_live <= s4_live;
    s5_count <= VW_W'($countones(s4_live));
  end

  // Carry the placement across the read
  always_ff @(posedge clk) begin
    s6_cmd <= s5_cmd;
    s6_sub_bank <= s5_sub_bank;
    s6_live <= s5_live;
    s6_count <= s5_count;
  end

  // Rotate the read words into chunk order
  always_ff @(posedge clk) begin
    s7_cmd   <= s6_cmd;
    s7_live  <= s6_live;
    s7_count <= s6_count;
    for (int w = 0; w < VEC_WORDS; w++) begin
      s7_words[w] <= s6_live[w] ? read_data[s6_sub_bank[w]] : '0;
    end
  end

  // Register the vector
  always_ff @(posedge clk) begin
    out_cmd <= s7_cmd;
    out_data <= s7_words;
    out_live <= s7_live;
    out_live_count <= s7_count;
  end

  // Advance the valid chain
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      s5_valid  <= 1'b0;
      s6_valid  <= 1'b0;
      s7_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      s4_valid  <= s3_valid;
      s5_valid  <= s4_valid;
      s6_valid  <= s5_valid;
      s7_valid  <= s6_valid;
      out_valid <= s7_valid;
    end
  end

  assign busy = s1_valid || s2_valid || s3_valid || s4_valid || s5_valid || s6_valid || s7_valid;
endmodule
