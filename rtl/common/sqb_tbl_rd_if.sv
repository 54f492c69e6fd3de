// Table read port

interface sqb_tbl_rd_if #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned DATA_W = 128
);
  logic req;
  logic [ADDR_W-1:0] addr;
  logic rvalid;
  logic [DATA_W-1:0] rdata;

  modport client(output req, output addr, input rvalid, input rdata);
  modport table_side(input req, input addr, output rvalid, output rdata);
endinterface
