// Statistics record to the write DMA

interface sqb_hdr_stats_if;
  import sqb_hdr_pkg::*;

  logic valid;
  logic ready;
  logic [AXI_DW-1:0] data;
  logic last;

  modport stats(output valid, output data, output last, input ready);
  modport dma(input valid, input data, input last, output ready);
endinterface
