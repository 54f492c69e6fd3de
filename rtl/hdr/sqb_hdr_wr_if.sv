// Frame control to the write DMA

interface sqb_hdr_wr_if;
  import sqb_hdr_pkg::*;

  logic start;
  logic stop;
  logic credit;
  logic done;
  logic idle;
  logic error;
  stream_e error_stream;
  logic [1:0] error_resp;

  modport ctrl(
      output start,
      output stop,
      input credit,
      input done,
      input idle,
      input error,
      input error_stream,
      input error_resp
  );
  modport dma(
      input start,
      input stop,
      output credit,
      output done,
      output idle,
      output error,
      output error_stream,
      output error_resp
  );
endinterface
