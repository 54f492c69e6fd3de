// Encoder macroblock kind and header row

module sqb_enc_decide_header
  import sqb_enc_pkg::*;
(
    input logic clk,

    // Take the kind, the pattern and the I_PCM fallback once the bounds have settled
    input logic take,

    // Winner
    input logic inter_win,
    input logic i16_win,
    input logic i4_win,
    input mv_t best_mv,
    input mv_t mvp,
    input mv_t mv_skip,
    input logic [1:0] i16_mode,
    input logic [1:0] chroma_mode,
    input logic [15:0][3:0] i4_modes,
    input logic [15:0][3:0] i4_pred_modes,

    // Counts and bit bounds of the final pass
    input logic [15:0][COUNT_W-1:0] luma_counts,
    input logic [7:0][COUNT_W-1:0] chroma_counts,
    input logic [COUNT_W-1:0] luma_dc_count,
    input logic [COUNT_W-1:0] chroma_dc_count,
    input logic [15:0] bound_final,
    input logic [15:0] bound_i4,

    // Macroblock
    input mb_pos_t pos,
    input logic [QP_W-1:0] qp,

    output logic pcm_next,
    output logic pcm,
    output mb_kind_e kind,
    output coef_header_t header
);
  localparam int unsigned HEADER_BITS = 192;
  localparam int unsigned BOUND_W = 17;

  logic all_zero;
  logic [3:0] luma_cbp;
  logic [1:0] chroma_cbp;
  logic [5:0] cbp;
  logic unused_fields;

  assign unused_fields = ^{pos.avail_c, pos.avail_d, pos.mx, pos.my};

  // Coded block pattern and the I_PCM fallback
  always_comb begin
    logic [BOUND_W-1:0] bound;
    for (int group = 0; group < 4; group++) begin
      luma_cbp[group] = (luma_counts[4*group] != '0) || (luma_counts[4*group+1] != '0) ||
          (luma_counts[4*group+2] != '0) || (luma_counts[4*group+3] != '0);
    end
    if (chroma_counts != '0) begin
      chroma_cbp = 2'd2;
    end else if (chroma_dc_count != '0) begin
      chroma_cbp = 2'd1;
    end else begin
      chroma_cbp = 2'd0;
    end
    all_zero = (luma_cbp == '0) && (chroma_cbp == '0) && (luma_dc_count == '0);
    bound = BOUND_W'(HEADER_BITS) + BOUND_W'(bound_final) + (i4_win ? BOUND_W'(bound_i4) : '0);
    pcm_next = (bound > BOUND_W'(MB_BIT_LIMIT)) && !(inter_win && all_zero && best_mv == mv_skip);
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pcm <= pcm_next;
      if (pcm_next) begin
        kind <= KIND_PCM;
      end else if (i4_win) begin
        kind <= KIND_I4X4;
      end else if (i16_win) begin
        kind <= KIND_I16;
      end else if (all_zero && best_mv == mv_skip) begin
        kind <= KIND_SKIP;
      end else begin
        kind <= KIND_INTER;
      end
      cbp <= {chroma_cbp, i16_win ? {4{|luma_cbp}} : luma_cbp};
    end
  end

  // Header row
  always_comb begin
    header = '0;
    header.kind = kind;
    header.i16_mode = i16_mode;
    header.chroma_mode = chroma_mode;
    for (int index = 0; index < 16; index++) begin
      header.prev_i4_flag[index] = (i4_modes[index] == i4_pred_modes[index]);
      header.rem_i4_mode[index] = (i4_modes[index] < i4_pred_modes[index]) ?
          3'(i4_modes[index]) : 3'(i4_modes[index] - 4'd1);
    end
    header.mvd.x = best_mv.x - mvp.x;
    header.mvd.y = best_mv.y - mvp.y;
    header.cbp = cbp;
    header.qp = qp;
    header.luma_counts = luma_counts;
    header.chroma_counts = chroma_counts;
    header.addr = pos.addr;
    header.first_in_slice = pos.first_in_slice;
    header.last_in_slice = pos.last_in_slice;
    header.last_in_frame = pos.last_in_frame;
    header.avail_a = pos.avail_a;
    header.avail_b = pos.avail_b;
  end
endmodule
