// Destination bank writes from post-processing

interface sqb_dst_if;
  import sqb_pkg::*;

  logic valid;
  logic ready;
  logic bank;
  logic [SUB_BANKS-1:0] enable;
  logic [SUB_BANKS-1:0][LINE_W-1:0] line;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] data;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] mask;
  logic idle;

  modport post(
      output valid,
      output bank,
      output enable,
      output line,
      output data,
      output mask,
      input ready,
      input idle
  );
  modport spad(
      input valid,
      input bank,
      input enable,
      input line,
      input data,
      input mask,
      output ready,
      output idle
  );
endinterface
