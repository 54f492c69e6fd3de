// Mode decision and the transform unit

interface sqb_enc_tq_if;
  import sqb_enc_pkg::*;

  // One 4x4 block of a pass: residual and prediction in raster order
  logic in_valid;
  logic in_ready;
  tq_kind_e in_kind;
  logic [4:0] in_block;
  logic in_last;
  logic [QP_W-1:0] in_qp;
  logic [15:0][8:0] in_residual;
  logic [15:0][SAMPLE_W-1:0] in_pred;

  // Levels of one block in scan order, as a coefficient buffer row, and its total count
  logic lvl_valid;
  logic [COEF_ROW_W-1:0] lvl_row;
  logic [COEF_W-1:0] lvl_data;
  logic [COUNT_W-1:0] lvl_count;

  // Reconstruction of one block in raster order
  logic rec_valid;
  logic [4:0] rec_block;
  logic [15:0][SAMPLE_W-1:0] rec_data;
  logic rec_last;

  modport decide(
      output in_valid,
      input in_ready,
      output in_kind,
      output in_block,
      output in_last,
      output in_qp,
      output in_residual,
      output in_pred,
      input lvl_valid,
      input lvl_row,
      input lvl_data,
      input lvl_count,
      input rec_valid,
      input rec_block,
      input rec_data,
      input rec_last
  );
  modport tq(
      input in_valid,
      output in_ready,
      input in_kind,
      input in_block,
      input in_last,
      input in_qp,
      input in_residual,
      input in_pred,
      output lvl_valid,
      output lvl_row,
      output lvl_data,
      output lvl_count,
      output rec_valid,
      output rec_block,
      output rec_data,
      output rec_last
  );
endinterface
