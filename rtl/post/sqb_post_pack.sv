// Destination packing and write port

module sqb_post_pack
  import sqb_pkg::*;
#(
    localparam int unsigned SCORE_LANES = (LANES < 16) ? LANES : 16,
    localparam int unsigned SCORE_W = 16,
    localparam int unsigned PAYLOAD_W = (LANES > SCORE_LANES * SCORE_W) ? LANES : SCORE_LANES * SCORE_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic score_mode,
    input logic dst_bank,
    input logic [3:0] gout,
    input logic [LIN_W:0] out_pitch,
    input logic in_valid,
    input logic [DIM_W-1:0] in_x,
    input logic [DIM_W-1:0] in_y,
    input logic [GRP_W-1:0] in_group,
    input logic [PAYLOAD_W-1:0] in_payload,
    input logic in_cand,
    sqb_dst_if.post dst,
    output logic cand_valid,
    input logic cand_ready,
    output logic [DIM_W-1:0] cand_x,
    output logic [DIM_W-1:0] cand_y,
    output logic [SCORE_LANES*SCORE_W-1:0] cand_scores,
    output logic retired,
    output logic busy
);
  localparam int unsigned BASE_W = LIN_W + 1;
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned WORDS_W = 4;
  localparam int unsigned PAIR_BITS = SUB_BANKS * WORD_BITS;

  typedef struct packed {
    logic cand;
    logic score;
    logic [WORDS_W-1:0] words;
    logic [2:0] first_bank;
    logic [2:0] low;
    logic [LINE_W-1:0] line;
    logic [OFFSET_W-1:0] offset;
    logic full;
    logic [PAYLOAD_W-1:0] payload;
    logic [DIM_W-1:0] x;
    logic [DIM_W-1:0] y;
  } pack_entry_t;

  logic [GRP_W+LANE_SHIFT-1:0] lane_base;
  logic [BASE_W-1:0] group_word;
  logic [LIN_W-1:0] base;
  logic [BASE_W-1:0] row_next_q;
  logic [BASE_W-1:0] pixel_next_q;
  logic [BASE_W-1:0] group_row_next;
  logic [BASE_W-1:0] group_pixel_next;
  logic [BASE_W-1:0] row_row_next;
  logic [BASE_W-1:0] row_pixel_next;
  logic [BASE_W-1:0] pixel_pixel_next;
  logic [LIN_W-1:0] linear;
  logic [BASE_W-1:0] pitch_q;
  logic [3:0] words_q;
  pack_entry_t entry_d;
  pack_entry_t entry_q;
  logic entry_valid;

  // Credits keep the queue from filling, so its ready is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_valid;
  pack_entry_t head;
  logic head_pop;
  logic [$clog2(POST_CREDITS + 1)-1:0] queue_count;

  logic out_valid;
  logic out_free;
  logic [SUB_BANKS-1:0] out_enable;
  logic [SUB_BANKS-1:0][LINE_W-1:0] out_line;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] out_data;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] out_mask;
  logic [PAIR_BITS-1:0] pairs;
  logic [WORD_BITS-1:0] lane_word;
  logic [WORD_BITS-1:0] lane_mask;
  logic [LINE_W-1:0] next_line;

  // Place the group within its word
  assign lane_base  = (GRP_W + LANE_SHIFT)'(in_group) << LANE_SHIFT;
  assign group_word = BASE_W'(lane_base >> 5);

  // Copy the layer's pitch and words per pixel
  // The layer config changes only while post-processing is idle, and the first pixel of the
  // new layer arrives a dozen cycles later, so the copies are always current. They keep the
  // config ports out of the address adders.
  always_ff @(posedge clk) begin
    pitch_q <= out_pitch;
    words_q <= gout;
  end

  // Walk the map in pixel order; rows and pixels never skip, so a running sum replaces y*P + x*G
  // The next row's and the next pixel's first words are kept ready, so a pixel's address is only
  // a choice and the adders start at registers rather than behind the compares on x and y.
  always_comb begin
    if (in_x == '0 && in_y == '0) begin
      base = group_word[LIN_W-1:0];
    end else if (in_x == '0) begin
      base = row_next_q[LIN_W-1:0];
    end else begin
      base = pixel_next_q[LIN_W-1:0];
    end
  end

  assign group_row_next   = group_word + pitch_q;
  assign group_pixel_next = group_word + BASE_W'(words_q);
  assign row_row_next     = row_next_q + pitch_q;
  assign row_pixel_next   = row_next_q + BASE_W'(words_q);
  assign pixel_pixel_next = pixel_next_q + BASE_W'(words_q);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      if (in_x == '0 && in_y == '0) begin
        row_next_q   <= group_row_next;
        pixel_next_q <= group_pixel_next;
      end else if (in_x == '0) begin
        row_next_q   <= row_row_next;
        pixel_next_q <= row_pixel_next;
      end else begin
        pixel_next_q <= pixel_pixel_next;
      end
    end
  end

  assign linear = base[LIN_W-1:0];

  always_comb begin
    entry_d.cand = in_cand;
    entry_d.score = score_mode;
    entry_d.words = score_mode ? WORDS_W'(words_q) : WORDS_W'(1);
    entry_d.first_bank = map_sub_bank(linear, words_q, in_x);
    entry_d.low = linear[2:0];
    entry_d.line = map_line(linear);
    entry_d.offset = OFFSET_W'(lane_base);
    entry_d.full = (OFFSET_W'(lane_base) == '0);
    entry_d.payload = in_payload;
    entry_d.x = in_x;
    entry_d.y = in_y;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= entry_d;
  end

  // Queue requests; credits keep the queue from filling
  sqb_ram_fifo #(
      .WIDTH ($bits(pack_entry_t)),
      .DEPTH (POST_CREDITS),
      .BYPASS(1'b1)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (entry_valid),
      .in_ready (fifo_ready),
      .in_data  (entry_q),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  assign out_free = !out_valid || dst.ready;
  assign head_pop = head_valid && out_free && (!head.cand || cand_ready);

  // Hand candidates over with their cell write
  assign cand_valid = head_valid && head.cand && out_free;
  assign cand_x = head.x;
  assign cand_y = head.y;
  assign cand_scores = head.payload[SCORE_LANES*SCORE_W-1:0];

  // Spread the request over the sub-banks
  assign pairs = PAIR_BITS'(head.payload);
  assign lane_word = WORD_BITS'(head.payload[LANES-1:0]) << head.offset;
  assign lane_mask = WORD_BITS'({LANES{1'b1}}) << head.offset;

  // Step the line once for all sub-banks, so that each bank's carry only selects it
  assign next_line = head.line + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      for (int b = 0; b < SUB_BANKS; b++) begin
        logic [2:0] index;
        logic [3:0] reach;
        logic carry;
        index = 3'(b) - head.first_bank;
        reach = {1'b0, head.low} + {1'b0, index};
        carry = (reach >= 4'd8);
        out_enable[b] <= ({1'b0, index} < head.words);
        out_line[b]   <= carry ? next_line : head.line;
        out_data[b]   <= head.score ? pairs[WORD_BITS*index+:WORD_BITS] : lane_word;
        out_mask[b]   <= (head.score || head.full) ? '1 : lane_mask;
      end
    end
  end

  assign dst.valid = out_valid;
  assign dst.bank = dst_bank;
  assign dst.enable = out_enable;
  assign dst.line = out_line;
  assign dst.data = out_data;
  assign dst.mask = out_mask;

  assign retired = dst.valid && dst.ready;
  assign busy = entry_valid || (queue_count != '0) || out_valid;
endmodule
