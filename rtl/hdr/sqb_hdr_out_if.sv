// Output pixel

interface sqb_hdr_out_if;
  import sqb_hdr_pkg::*;

  logic valid;
  out_pos_t pos;
  logic [PIX_W-1:0] pixel;

  modport denoise(output valid, output pos, output pixel);
  modport sink(input valid, input pos, input pixel);
endinterface
