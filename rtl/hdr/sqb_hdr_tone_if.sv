// Tone-mapped pixel

interface sqb_hdr_tone_if;
  import sqb_hdr_pkg::*;

  logic valid;
  pos_t pos;
  logic [PIX_W-1:0] current;
  logic [PIX_W-1:0] reference;

  modport tone(output valid, output pos, output current, output reference);
  modport window(input valid, input pos, input current, input reference);
endinterface
