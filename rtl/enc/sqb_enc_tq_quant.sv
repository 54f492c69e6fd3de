// Forward quantizer

module sqb_enc_tq_quant
  import sqb_enc_pkg::*;
  import sqb_enc_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic signed [15:0][FWD_W-1:0] in_data,
    input tag_t in_tag,
    output logic out_valid,
    output logic signed [15:0][LVL_W-1:0] out_level,
    output tag_t out_tag
);
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned BASE_SHIFT = 15;
  localparam int unsigned ROUND_W = 23;
  localparam int unsigned ROUND_INDEX_W = 4;
  localparam int unsigned TREE_ROWS = MF_W + 1;
  localparam int unsigned TREE_LEVELS = 6;

  // Magnitude stage
  logic mag_valid;
  tag_t mag_tag;
  logic [15:0][MAG_W-1:0] mag;
  logic [15:0][MF_W-1:0] mag_mf;
  logic [15:0] mag_negative;
  logic [ROUND_W-1:0] mag_round;
  logic [SHIFT_W-1:0] mag_shift;

  // Multiply stage
  logic product_valid;
  tag_t product_tag;
  logic [15:0][PROD_W-1:0] product_sum;
  logic [15:0][PROD_W-1:0] product_carry;
  logic [15:0] product_negative;
  logic [SHIFT_W-1:0] product_shift;

  // Carry add stage
  logic sum_valid;
  tag_t sum_tag;
  logic [15:0][PROD_W-1:0] sum;
  logic [15:0] sum_negative;
  logic [SHIFT_W-1:0] sum_shift;

  logic in_dc;
  logic [15:0][MAG_W-1:0] mag_next;
  logic [15:0][MF_W-1:0] mf_next;
  logic [15:0][LVL_W-1:0] level_next;

  // Multiply and add the rounding offset into a sum and a carry word through a tree of 3:2
  // compressors. The carry-propagate add is left to the next stage, because a full multiply with
  // its final add misses the clock.
  function automatic logic [1:0][PROD_W-1:0] multiply(logic [MAG_W-1:0] value,
                                                      logic [MF_W-1:0] multiplier,
                                                      logic [ROUND_W-1:0] addend);
    logic [TREE_ROWS-1:0][PROD_W-1:0] rows;
    logic [TREE_ROWS-1:0][PROD_W-1:0] next_rows;
    int count;
    int next_count;
    for (int bit_index = 0; bit_index < MF_W; bit_index++) begin
      rows[bit_index] = multiplier[bit_index] ? (PROD_W'(value) << bit_index) : '0;
    end
    rows[MF_W] = PROD_W'(addend);
    count = TREE_ROWS;
    for (int level = 0; level < TREE_LEVELS; level++) begin
      next_rows = '0;
      next_count = 0;
      for (int row = 0; row < TREE_ROWS; row++) begin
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
      rows = next_rows;
      count = next_count;
    end
    return {rows[1], rows[0]};
  endfunction

  assign in_dc = (in_tag.shape == SHAPE_LUMA_DC) || (in_tag.shape == SHAPE_CHROMA_DC);

  // Take magnitudes and pick multipliers
  always_comb begin
    for (int position = 0; position < 16; position++) begin
      logic [FWD_W-1:0] magnitude;
      magnitude = in_data[position][FWD_W-1] ? -in_data[position] : in_data[position];
      if (in_tag.shape == SHAPE_LUMA_DC) magnitude = magnitude >> 1;
      mag_next[position] = MAG_W'(magnitude);
      if ((in_tag.shape == SHAPE_AC) && (position == 0)) mag_next[position] = '0;
      mf_next[position] = in_dc ? MF[in_tag.qp_rem][0] : MF[in_tag.qp_rem][position_class(position[2], position[0])];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mag_valid <= 1'b0;
      product_valid <= 1'b0;
      sum_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      mag_valid <= in_valid;
      product_valid <= mag_valid;
      sum_valid <= product_valid;
      out_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    mag_tag <= in_tag;
    mag <= mag_next;
    mag_mf <= mf_next;
    for (int position = 0; position < 16; position++) begin
      mag_negative[position] <= in_data[position][FWD_W-1];
    end
    mag_round <= ROUND[ROUND_INDEX_W'(in_tag.qp_div) + ROUND_INDEX_W'(in_tag.intra) +
        ROUND_INDEX_W'(in_dc)];
    mag_shift <= SHIFT_W'(BASE_SHIFT) + SHIFT_W'(in_tag.qp_div) + SHIFT_W'(in_dc);
  end

  // Multiply
  always_ff @(posedge clk) begin
    product_tag <= mag_tag;
    for (int position = 0; position < 16; position++) begin
      {product_carry[position], product_sum[position]} <= multiply(
          mag[position], mag_mf[position], mag_round);
    end
    product_negative <= mag_negative;
    product_shift <= mag_shift;
  end

  // Add the carry word
  always_ff @(posedge clk) begin
    sum_tag <= product_tag;
    for (int position = 0; position < 16; position++) begin
      sum[position] <= product_sum[position] + product_carry[position];
    end
    sum_negative <= product_negative;
    sum_shift <= product_shift;
  end

  // Shift, clamp and restore the sign
  always_comb begin
    for (int position = 0; position < 16; position++) begin
      logic [PROD_W-1:0] shifted;
      logic [LVL_W-1:0] magnitude;
      shifted = sum[position] >> sum_shift;
      magnitude = (shifted > PROD_W'(LEVEL_MAX)) ? LVL_W'(LEVEL_MAX) : LVL_W'(shifted);
      level_next[position] = sum_negative[position] ? -magnitude : magnitude;
    end
  end

  always_ff @(posedge clk) begin
    out_tag <= sum_tag;
    out_level <= level_next;
  end
endmodule
