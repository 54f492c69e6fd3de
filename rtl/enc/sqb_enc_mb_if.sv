// Macroblock handover from frame control to mode decision

interface sqb_enc_mb_if;
  import sqb_enc_pkg::*;

  logic valid;
  logic ready;
  mb_pos_t pos;
  logic done;

  modport ctrl(output valid, input ready, output pos, input done);
  modport stage(input valid, output ready, input pos, output done);
endinterface
