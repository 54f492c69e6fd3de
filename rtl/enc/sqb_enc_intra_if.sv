// Mode decision and intra prediction

interface sqb_enc_intra_if;
  import sqb_enc_pkg::*;

  // Macroblock start and its neighbours from the line store
  logic mb_start;
  mb_pos_t pos;
  logic nb_valid;
  nb_info_t nb_a;
  nb_info_t nb_b;
  nb_info_t nb_c;
  nb_info_t nb_d;

  // Prediction request
  logic req_valid;
  logic req_ready;
  pred_kind_e req_kind;
  logic [3:0] req_mode;
  logic [3:0] req_block;

  // Prediction: one I16x16 row, one chroma row of Cb and Cr pairs, or one 4x4 block in raster order
  logic pred_valid;
  logic [3:0] pred_row;
  logic [AXI_DW-1:0] pred_data;
  logic pred_avail;
  logic pred_last;

  // Reconstructed 4x4 block of the I4x4 loop, in raster order
  logic blk_valid;
  logic [3:0] blk_index;
  logic [AXI_DW-1:0] blk_data;

  // Final macroblock for the line store and the left neighbour
  logic commit_valid;
  mb_kind_e commit_kind;
  mv_t commit_mv;
  logic [15:0][3:0] commit_modes;

  modport decide(
      output mb_start,
      output pos,
      input nb_valid,
      input nb_a,
      input nb_b,
      input nb_c,
      input nb_d,
      output req_valid,
      input req_ready,
      output req_kind,
      output req_mode,
      output req_block,
      input pred_valid,
      input pred_row,
      input pred_data,
      input pred_avail,
      input pred_last,
      output blk_valid,
      output blk_index,
      output blk_data,
      output commit_valid,
      output commit_kind,
      output commit_mv,
      output commit_modes
  );
  modport intra(
      input mb_start,
      input pos,
      output nb_valid,
      output nb_a,
      output nb_b,
      output nb_c,
      output nb_d,
      input req_valid,
      output req_ready,
      input req_kind,
      input req_mode,
      input req_block,
      output pred_valid,
      output pred_row,
      output pred_data,
      output pred_avail,
      output pred_last,
      input blk_valid,
      input blk_index,
      input blk_data,
      input commit_valid,
      input commit_kind,
      input commit_mv,
      input commit_modes
  );
endinterface
