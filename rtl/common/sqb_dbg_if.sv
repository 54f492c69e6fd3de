// Scratchpad debug window

interface sqb_dbg_if;
  import sqb_pkg::*;

  logic req;
  logic write;
  logic [15:0] addr;
  logic [WORD_BITS-1:0] wdata;
  logic rvalid;
  logic [WORD_BITS-1:0] rdata;

  modport host(output req, output write, output addr, output wdata, input rvalid, input rdata);
  modport spad(input req, input write, input addr, input wdata, output rvalid, output rdata);
endinterface
