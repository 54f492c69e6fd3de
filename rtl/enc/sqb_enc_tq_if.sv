// Mode decision and the transform unit

interface sqb_enc_tq_if;
  import sqb_enc_pkg::*;

  // Block transfer
  // A block moves when in_valid and in_ready are both high. Every block of a pass carries the
  // same kind and luma QP, and in_last marks the pass's last block. The unit forms chroma QP
  // itself. A luma pass sends blocks 0..15 and a chroma pass blocks 16..23, each block once,
  // and a TQ_I4 block may be any one of 0..15. Residuals are 9-bit two's complement.

  // Ready
  // in_ready is low during reset and the cycle after it, for one cycle whenever a DC block
  // enters the pipeline, and while a block of TQ_I16_LUMA or a chroma pass would start a DC
  // group (luma, or Cb with Cr) whose previous pass has not yet moved its last block into
  // reconstruction, which happens four cycles before that pass's rec_last. in_ready can
  // depend on in_kind. A refused block stays offered unchanged until it is taken.

  // Levels
  // One lvl beat per coefficient buffer row, 8 cycles after its block moved, in input order.
  // The luma DC row follows the sixteen AC rows of its pass and the chroma DC row (Cb 0..3, Cr
  // 4..7) the eight chroma AC rows. Scan position k sits in lvl_data[16*k+:16] as a signed
  // level, and position 0 of an AC row of I16x16 or chroma holds 0. lvl_count is the number of
  // nonzero levels in the row.

  // Reconstruction
  // TQ_I4 and TQ_INTER_LUMA blocks come back 12 cycles after they moved, in input order. Blocks
  // of a pass with a DC group come back after that group's DC row, in input order. rec_last
  // marks the last block of a pass, and by then every lvl beat of the pass has been sent.

  // No back-pressure on outputs
  // lvl and rec have no ready signal, so the mode decision unit takes every beat.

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
