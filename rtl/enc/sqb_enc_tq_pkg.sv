// Transform unit types and tables

package sqb_enc_tq_pkg;
  import sqb_enc_pkg::*;

  // Widths
  localparam int unsigned FWD_W = 18;
  localparam int unsigned MAG_W = 16;
  localparam int unsigned MF_W = 14;
  localparam int unsigned PROD_W = 30;
  localparam int unsigned LVL_W = 13;
  localparam int unsigned DEQ_W = 18;
  localparam int unsigned INV_W = 21;
  localparam int unsigned SCALE_W = 27;
  localparam int unsigned QDIV_W = 4;
  localparam int unsigned QREM_W = 3;
  localparam int unsigned BLOCK_W = 5;
  localparam int unsigned LUMA_BLOCKS = 16;
  localparam int unsigned CHROMA_BLOCKS = 8;
  localparam int unsigned FIRST_CHROMA_BLOCK = 16;
  localparam int unsigned HOLD_DEPTH = LUMA_BLOCKS + CHROMA_BLOCKS;

  // Block shapes in the pipeline
  typedef enum logic [1:0] {
    SHAPE_BLOCK     = 2'd0,
    SHAPE_AC        = 2'd1,
    SHAPE_LUMA_DC   = 2'd2,
    SHAPE_CHROMA_DC = 2'd3
  } shape_e;

  // Transform modes of the butterfly cores
  typedef enum logic [1:0] {
    CORE_TRANSFORM = 2'd0,
    CORE_HADAMARD  = 2'd1,
    CORE_BYPASS    = 2'd2
  } core_mode_e;

  // Side information that travels with a block
  typedef struct packed {
    shape_e shape;
    logic intra;
    logic [BLOCK_W-1:0] block;
    logic last;
    logic closes_group;
    logic [QDIV_W-1:0] qp_div;
    logic [QREM_W-1:0] qp_rem;
    logic [15:0][SAMPLE_W-1:0] pred;
  } tag_t;

  // QP / 6 and QP % 6, padded to a power of two with entries that a legal QP never reads
  localparam logic [QDIV_W-1:0] QP_DIV[64] = '{
      0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 3, 3, 3, 3, 3, 3, 4, 4, 4, 4, 4, 4, 5,
      5, 5, 5, 5, 5, 6, 6, 6, 6, 6, 6, 7, 7, 7, 7, 7, 7, 8, 8, 8, 8,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };
  localparam logic [QREM_W-1:0] QP_REM[64] = '{
      0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 0,
      1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 0, 1, 2, 3,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };

  // Chroma QP over the clipped index (ITU-T H.264, Table 8-15), padded likewise
  localparam logic [QP_W-1:0] CHROMA_QP[64] = '{
      0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25,
      26, 27, 28, 29, 29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36, 36, 37, 37, 37, 38, 38, 38, 39,
      39, 39, 39,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };

  // Forward multipliers by QP % 6 and position class, padded with unused rows
  localparam logic [2:0][MF_W-1:0] MF[8] = '{
      '{14'd8066, 14'd5243, 14'd13107},
      '{14'd7490, 14'd4660, 14'd11916},
      '{14'd6554, 14'd4194, 14'd10082},
      '{14'd5825, 14'd3647, 14'd9362},
      '{14'd5243, 14'd3355, 14'd8192},
      '{14'd4559, 14'd2893, 14'd7282},
      '{14'd0, 14'd0, 14'd0},
      '{14'd0, 14'd0, 14'd0}
  };

  // Dequantization scale by QP % 6 and position class (ITU-T H.264, 8.5.9)
  localparam logic [2:0][4:0] NORM[8] = '{
      '{5'd13, 5'd16, 5'd10},
      '{5'd14, 5'd18, 5'd11},
      '{5'd16, 5'd20, 5'd13},
      '{5'd18, 5'd23, 5'd14},
      '{5'd20, 5'd25, 5'd16},
      '{5'd23, 5'd29, 5'd18},
      '{5'd0, 5'd0, 5'd0},
      '{5'd0, 5'd0, 5'd0}
  };

  // Rounding offsets floor(2^(15 + k) / 6); intra and the DC shift step k up
  localparam logic [22:0] ROUND[16] = '{
      23'd5461, 23'd10922, 23'd21845, 23'd43690, 23'd87381, 23'd174762, 23'd349525,
      23'd699050, 23'd1398101, 23'd2796202, 23'd5592405, 23'd0, 23'd0, 23'd0, 23'd0, 23'd0
  };

  // Raster position of each scan position (ITU-T H.264, Table 8-13, frame scan)
  localparam logic [3:0] ZIGZAG[16] = '{
      4'd0, 4'd1, 4'd4, 4'd8, 4'd5, 4'd2, 4'd3, 4'd6, 4'd9, 4'd12, 4'd13, 4'd10, 4'd7, 4'd11,
      4'd14, 4'd15
  };

  // Position class from row and column parity: 0 both even, 1 both odd, 2 mixed
  function automatic logic [1:0] position_class(logic row_odd, logic column_odd);
    if (!row_odd && !column_odd) return 2'd0;
    if (row_odd && column_odd) return 2'd1;
    return 2'd2;
  endfunction

  // Raster index of a luma block in the DC matrix, from luma4x4BlkIdx (ITU-T H.264, 6.4.3)
  function automatic logic [3:0] luma_dc_index(logic [3:0] block);
    return {block[3], block[1], block[2], block[0]};
  endfunction
endpackage
