// Issued slot

interface sqb_hdr_slot_if;
  import sqb_hdr_pkg::*;

  logic valid;
  pos_t pos;
  logic [READ_STREAMS-1:0][PIX_W-1:0] sample;

  modport ctrl(output valid, output pos, output sample);
  modport merge(input valid, input pos, input sample);
endinterface
