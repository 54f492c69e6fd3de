// Job traffic errors from the DMA

interface sqb_dma_err_if;
  import sqb_pkg::*;

  logic valid;
  client_e client;
  logic [1:0] resp;

  modport dma(output valid, output client, output resp);
  modport seq(input valid, input client, input resp);
endinterface
