// Motion compensation requests from mode decision

interface sqb_enc_mc_if;
  import sqb_enc_pkg::*;

  // One prediction: luma 16x16 or chroma 8x8 Cb and Cr at a vector
  logic cmd_valid;
  logic cmd_ready;
  logic cmd_chroma;
  mv_t cmd_mv;
  logic [MB_COL_W-1:0] cmd_mx;
  logic [MB_ROW_W-1:0] cmd_my;

  // Prediction rows in order: sixteen luma samples, or eight Cb and Cr pairs
  logic pred_valid;
  logic [3:0] pred_row;
  logic [AXI_DW-1:0] pred_data;
  logic pred_last;

  modport decide(
      output cmd_valid,
      input cmd_ready,
      output cmd_chroma,
      output cmd_mv,
      output cmd_mx,
      output cmd_my,
      input pred_valid,
      input pred_row,
      input pred_data,
      input pred_last
  );
  modport mc(
      input cmd_valid,
      output cmd_ready,
      input cmd_chroma,
      input cmd_mv,
      input cmd_mx,
      input cmd_my,
      output pred_valid,
      output pred_row,
      output pred_data,
      output pred_last
  );
endinterface
