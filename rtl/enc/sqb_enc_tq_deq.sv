// Dequantizer

module sqb_enc_tq_deq
  import sqb_enc_tq_pkg::*;
(
    input logic signed [15:0][LVL_W-1:0] in_level,
    input logic signed [DEQ_W-1:0] in_dc,
    input shape_e in_shape,
    input logic [QDIV_W-1:0] in_qp_div,
    input logic [QREM_W-1:0] in_qp_rem,
    output core_mode_e out_mode,
    output logic signed [15:0][INV_W-1:0] out_data
);
  localparam int unsigned PRODUCT_W = LVL_W + 6;
  localparam int unsigned SHIFTED_W = PRODUCT_W + 8;

  // Scale levels, or place the DC value, or take the chroma DC 2x2 transform
  always_comb begin
    out_data = '0;
    out_mode = CORE_TRANSFORM;
    case (in_shape)
      SHAPE_LUMA_DC: begin
        out_mode = CORE_HADAMARD;
        for (int position = 0; position < 16; position++) begin
          out_data[position] = INV_W'($signed(in_level[position]));
        end
      end
      SHAPE_CHROMA_DC: begin
        out_mode = CORE_BYPASS;
        for (int component = 0; component < 2; component++) begin
          logic signed [INV_W-1:0] c0;
          logic signed [INV_W-1:0] c1;
          logic signed [INV_W-1:0] c2;
          logic signed [INV_W-1:0] c3;
          c0 = INV_W'($signed(in_level[4*component]));
          c1 = INV_W'($signed(in_level[4*component+1]));
          c2 = INV_W'($signed(in_level[4*component+2]));
          c3 = INV_W'($signed(in_level[4*component+3]));
          out_data[4*component] = c0 + c1 + c2 + c3;
          out_data[4*component+1] = c0 - c1 + c2 - c3;
          out_data[4*component+2] = c0 + c1 - c2 - c3;
          out_data[4*component+3] = c0 - c1 - c2 + c3;
        end
      end
      default: begin
        for (int position = 0; position < 16; position++) begin
          logic signed [PRODUCT_W-1:0] product;
          logic signed [DEQ_W-1:0] scaled;
          product = $signed(in_level[position]) *
              $signed({1'b0, NORM[in_qp_rem][position_class(position[2], position[0])]});
          scaled = DEQ_W'(SHIFTED_W'(product) <<< in_qp_div);
          out_data[position] = INV_W'(scaled);
        end
        if (in_shape == SHAPE_AC) out_data[0] = INV_W'(in_dc);
      end
    endcase
  end

endmodule
