// Entropy coder cover points

module sqb_enc_cavlc_cov
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Header row as it is read
    input logic header_read,
    input coef_header_t header,
    input logic p_frame,

    // Elements
    input logic end_skip,
    input logic last_in_frame,
    input logic qp_delta,
    input logic [QP_W-1:0] qp,
    input logic [QP_W-1:0] qp_pred
);
  logic intra;

  assign intra = header_read && (header.kind == KIND_I4X4 || header.kind == KIND_I16);

  // Macroblock kinds
  c_mb_i4x4 :
  cover property (@(posedge clk) disable iff (!rst_n) header_read && header.kind == KIND_I4X4);
  c_mb_i16 :
  cover property (@(posedge clk) disable iff (!rst_n) header_read && header.kind == KIND_I16);
  c_mb_pcm :
  cover property (@(posedge clk) disable iff (!rst_n) header_read && header.kind == KIND_PCM);
  c_mb_inter :
  cover property (@(posedge clk) disable iff (!rst_n) header_read && header.kind == KIND_INTER);
  c_mb_skip :
  cover property (@(posedge clk) disable iff (!rst_n) header_read && header.kind == KIND_SKIP);
  c_mb_intra_in_p :
  cover property (@(posedge clk) disable iff (!rst_n) intra && p_frame);
  c_mb_inter_no_residual :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_read && header.kind == KIND_INTER && header.cbp == '0);

  // I16x16 luma modes
  c_i16_vertical :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_read && header.kind == KIND_I16 && header.i16_mode == I16_VERTICAL);
  c_i16_horizontal :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_read && header.kind == KIND_I16 && header.i16_mode == I16_HORIZONTAL);
  c_i16_dc :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_read && header.kind == KIND_I16 && header.i16_mode == I16_DC);
  c_i16_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_read && header.kind == KIND_I16 && header.i16_mode == I16_PLANE);

  // Chroma intra modes
  c_chroma_dc :
  cover property (@(posedge clk) disable iff (!rst_n) intra && header.chroma_mode == CHROMA_DC);
  c_chroma_horizontal :
  cover property (@(posedge clk) disable iff (!rst_n) intra && header.chroma_mode == CHROMA_HORIZONTAL);
  c_chroma_vertical :
  cover property (@(posedge clk) disable iff (!rst_n) intra && header.chroma_mode == CHROMA_VERTICAL);
  c_chroma_plane :
  cover property (@(posedge clk) disable iff (!rst_n) intra && header.chroma_mode == CHROMA_PLANE);

  // Skip runs that close a slice, and QP changes
  c_skip_run_slice_end :
  cover property (@(posedge clk) disable iff (!rst_n) end_skip && !last_in_frame);
  c_skip_run_frame_end :
  cover property (@(posedge clk) disable iff (!rst_n) end_skip && last_in_frame);
  c_qp_change :
  cover property (@(posedge clk) disable iff (!rst_n) qp_delta && qp != qp_pred);
endmodule
