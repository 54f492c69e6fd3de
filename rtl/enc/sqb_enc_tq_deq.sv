// Dequantizer

module sqb_enc_tq_deq
  import sqb_enc_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic signed [15:0][LVL_W-1:0] in_level,
    input logic signed [DEQ_W-1:0] in_dc,
    input scale_t in_scale,
    input tag_t in_tag,
    output logic out_valid,
    output core_mode_e out_mode,
    output logic signed [15:0][INV_W-1:0] out_data,
    output tag_t out_tag
);
  localparam int unsigned TREE_ROWS = NORM_W;
  localparam int unsigned TREE_LEVELS = 3;

  logic [15:0][DEQ_W-1:0] sum_next;
  logic [15:0][DEQ_W-1:0] carry_next;

  // Partial product stage
  logic [15:0][DEQ_W-1:0] product_sum;
  logic [15:0][DEQ_W-1:0] product_carry;

  // Multiply the shifted level by the scale into a sum and a carry word through 3:2 compressors.
  // The words are cut to DEQ_W bits, which gives the same low bits as the full product shifted
  // by QP / 6.
  function automatic logic [1:0][DEQ_W-1:0] multiply(logic [DEQ_W-1:0] value,
                                                     logic [NORM_W-1:0] multiplier);
    logic [TREE_ROWS-1:0][DEQ_W-1:0] rows;
    logic [TREE_ROWS-1:0][DEQ_W-1:0] next_rows;
    int count;
    int next_count;
    for (int bit_index = 0; bit_index < NORM_W; bit_index++) begin
      rows[bit_index] = multiplier[bit_index] ? (value << bit_index) : '0;
    end
    count = TREE_ROWS;
    for (int level = 0; level < TREE_LEVELS; level++) begin
      next_rows  = '0;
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
      rows  = next_rows;
      count = next_count;
    end
    return {rows[1], rows[0]};
  endfunction

  // Form the product words, or place the DC value, or take the chroma DC 2x2 transform
  always_comb begin
    sum_next   = '0;
    carry_next = '0;
    case (in_tag.shape)
      SHAPE_LUMA_DC: begin
        for (int position = 0; position < 16; position++) begin
          sum_next[position] = DEQ_W'($signed(in_level[position]));
        end
      end
      SHAPE_CHROMA_DC: begin
        for (int component = 0; component < 2; component++) begin
          logic signed [DEQ_W-1:0] c0;
          logic signed [DEQ_W-1:0] c1;
          logic signed [DEQ_W-1:0] c2;
          logic signed [DEQ_W-1:0] c3;
          c0 = DEQ_W'($signed(in_level[4*component]));
          c1 = DEQ_W'($signed(in_level[4*component+1]));
          c2 = DEQ_W'($signed(in_level[4*component+2]));
          c3 = DEQ_W'($signed(in_level[4*component+3]));
          sum_next[4*component] = c0 + c1 + c2 + c3;
          sum_next[4*component+1] = c0 - c1 + c2 - c3;
          sum_next[4*component+2] = c0 + c1 - c2 - c3;
          sum_next[4*component+3] = c0 - c1 - c2 + c3;
        end
      end
      default: begin
        for (int position = 0; position < 16; position++) begin
          logic [DEQ_W-1:0] shifted;
          shifted = DEQ_W'($signed(in_level[position])) << in_tag.qp_div;
          {carry_next[position], sum_next[position]} =
              multiply(shifted, in_scale[position_class(position[2], position[0])]);
        end
        if (in_tag.shape == SHAPE_AC) begin
          sum_next[0]   = in_dc;
          carry_next[0] = '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    product_sum   <= sum_next;
    product_carry <= carry_next;
    out_tag       <= in_tag;
  end

  // Add the carry word
  always_comb begin
    for (int position = 0; position < 16; position++) begin
      out_data[position] = INV_W'($signed(DEQ_W'(product_sum[position] + product_carry[position])));
    end
  end

  always_comb begin
    case (out_tag.shape)
      SHAPE_LUMA_DC:   out_mode = CORE_HADAMARD;
      SHAPE_CHROMA_DC: out_mode = CORE_BYPASS;
      default:         out_mode = CORE_TRANSFORM;
    endcase
  end
endmodule
