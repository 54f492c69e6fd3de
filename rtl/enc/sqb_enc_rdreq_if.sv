// Read requests of one fetcher and their returned beats

interface sqb_enc_rdreq_if;
  import sqb_enc_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [AXI_AW-1:0] req_addr;
  logic [BURST_W-1:0] req_beats;

  logic rsp_valid;
  logic [AXI_DW-1:0] rsp_data;
  logic rsp_last;

  modport fetch(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_beats,
      input rsp_valid,
      input rsp_data,
      input rsp_last
  );
  modport dma(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_beats,
      output rsp_valid,
      output rsp_data,
      output rsp_last
  );
endinterface
