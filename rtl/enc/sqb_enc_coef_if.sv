// Coefficient buffer between mode decision and the entropy coder

interface sqb_enc_coef_if;
  import sqb_enc_pkg::*;

  // Rows of one macroblock, then its commit
  logic wr_valid;
  logic [COEF_ROW_W-1:0] wr_row;
  logic [COEF_W-1:0] wr_data;
  logic commit;

  // A half of the buffer is free
  logic space;

  // The coder has coded a macroblock and released its half
  logic taken;
  logic taken_last;

  modport decide(output wr_valid, output wr_row, output wr_data, output commit, input space);
  modport coder(
      input wr_valid,
      input wr_row,
      input wr_data,
      input commit,
      output space,
      output taken,
      output taken_last
  );
  modport ctrl(input commit, input space, input taken, input taken_last);
endinterface
