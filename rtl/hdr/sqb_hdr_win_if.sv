// Same-colour window of one output pixel

interface sqb_hdr_win_if;
  import sqb_hdr_pkg::*;

  logic valid;
  out_pos_t pos;
  logic [TAPS-1:0][PIX_W-1:0] current;
  logic [TAPS-1:0][PIX_W-1:0] difference;
  logic [PIX_W-1:0] reference;

  modport window(output valid, output pos, output current, output difference, output reference);
  modport denoise(input valid, input pos, input current, input difference, input reference);
endinterface
