// Errors and drain of one DMA direction

interface sqb_enc_err_if;
  import sqb_enc_pkg::*;

  logic error;
  stream_e stream;
  logic [1:0] resp;
  logic idle;

  modport dma(output error, output stream, output resp, output idle);
  modport ctrl(input error, input stream, input resp, input idle);
endinterface
