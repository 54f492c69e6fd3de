// Reconstructed macroblock rows to the REC buffer and the line store

interface sqb_enc_rec_if;
  import sqb_enc_pkg::*;

  logic wr_valid;
  logic wr_chroma;
  logic [3:0] wr_row;
  logic [MB_COL_W-1:0] wr_mx;
  logic [AXI_DW-1:0] wr_data;
  logic commit;

  // The buffer can take every row of the next macroblock
  logic space;

  modport decide(
      output wr_valid,
      output wr_chroma,
      output wr_row,
      output wr_mx,
      output wr_data,
      output commit,
      input space
  );
  modport buffer(
      input wr_valid,
      input wr_chroma,
      input wr_row,
      input wr_mx,
      input wr_data,
      input commit,
      output space
  );
  modport observe(
      input wr_valid,
      input wr_chroma,
      input wr_row,
      input wr_mx,
      input wr_data,
      input commit
  );
endinterface
