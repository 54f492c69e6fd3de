// Pixel stream head

interface sqb_hdr_px_if;
  import sqb_hdr_pkg::*;

  logic valid;
  logic [PIX_W-1:0] data;
  logic take;

  modport stream(output valid, output data, input take);
  modport ctrl(input valid, input data, output take);
endinterface
