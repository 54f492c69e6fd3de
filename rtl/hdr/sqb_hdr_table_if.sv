// Host port to the curve tables

interface sqb_hdr_table_if;
  import sqb_hdr_pkg::*;

  logic req_valid;
  logic req_write;
  logic [AXIL_AW-1:0] req_addr;
  logic [AXIL_DW-1:0] req_wdata;
  logic rsp_valid;
  logic [AXIL_DW-1:0] rsp_rdata;

  modport regs(
      output req_valid,
      output req_write,
      output req_addr,
      output req_wdata,
      input rsp_valid,
      input rsp_rdata
  );
  modport curves(
      input req_valid,
      input req_write,
      input req_addr,
      input req_wdata,
      output rsp_valid,
      output rsp_rdata
  );
endinterface
