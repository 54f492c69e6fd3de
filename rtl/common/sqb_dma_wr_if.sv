// DMA write client port

interface sqb_dma_wr_if;
  import sqb_pkg::*;

  localparam int unsigned WR_BEATS = 4;

  logic req_valid;
  logic req_ready;
  logic [AXI_AW-1:0] req_addr;
  logic [2:0] req_beats;
  logic [WR_BEATS-1:0][AXI_DW-1:0] req_data;
  logic [WR_BEATS-1:0][AXI_STRBW-1:0] req_strb;
  logic done;
  logic [1:0] done_resp;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      output req_data,
      output req_strb,
      input req_ready,
      input done,
      input done_resp
  );
  modport dma(
      input req_valid,
      input req_addr,
      input req_beats,
      input req_data,
      input req_strb,
      output req_ready,
      output done,
      output done_resp
  );
endinterface
