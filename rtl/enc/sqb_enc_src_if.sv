// Source macroblock reads from the source buffer

interface sqb_enc_src_if;
  import sqb_enc_pkg::*;

  // Request: luma row 0..15 or chroma row 0..7 of the current macroblock
  logic rd_valid;
  logic rd_chroma;
  logic [3:0] rd_row;

  // Sixteen luma samples or eight Cb and Cr pairs, SRC_LATENCY cycles after the request
  logic [AXI_DW-1:0] rd_data;

  modport decide(output rd_valid, output rd_chroma, output rd_row, input rd_data);
  modport buffer(input rd_valid, input rd_chroma, input rd_row, output rd_data);
endinterface
