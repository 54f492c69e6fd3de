// Merged linear pixel

interface sqb_hdr_lin_if;
  import sqb_hdr_pkg::*;

  logic valid;
  pos_t pos;
  logic [LIN_W-1:0] linear;
  logic [PIX_W-1:0] reference;

  modport merge(output valid, output pos, output linear, output reference);
  modport tone(input valid, input pos, input linear, input reference);
endinterface
