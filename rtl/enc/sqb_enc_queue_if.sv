// Frame queue to frame control

interface sqb_enc_queue_if;
  import sqb_enc_pkg::*;

  logic valid;
  frame_cfg_t cfg;
  logic pop;

  modport regs(output valid, output cfg, input pop);
  modport ctrl(input valid, input cfg, output pop);
endinterface
