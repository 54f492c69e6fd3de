// DMA read client port

interface sqb_dma_rd_if;
  import sqb_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [AXI_AW-1:0] req_addr;
  logic [REQ_BEATS_W-1:0] req_beats;
  logic rsp_valid;
  logic [AXI_DW-1:0] rsp_data;
  logic done;
  logic done_err;
  logic [1:0] done_resp;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input done,
      input done_err,
      input done_resp
  );
  modport dma(
      input req_valid,
      input req_addr,
      input req_beats,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output done,
      output done_err,
      output done_resp
  );
endinterface
