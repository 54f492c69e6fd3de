// Frame control to the read DMA

interface sqb_hdr_rd_if;
  import sqb_hdr_pkg::*;

  logic start;
  logic stop;
  logic idle;
  logic error;
  stream_e error_stream;
  logic [1:0] error_resp;

  modport ctrl(
      output start,
      output stop,
      input idle,
      input error,
      input error_stream,
      input error_resp
  );
  modport dma(
      input start,
      input stop,
      output idle,
      output error,
      output error_stream,
      output error_resp
  );
endinterface
