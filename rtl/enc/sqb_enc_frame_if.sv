// Frame settings and teardown from frame control to every unit

interface sqb_enc_frame_if;
  import sqb_enc_pkg::*;

  frame_cfg_t cfg;
  logic start;
  logic running;
  logic stop;

  modport ctrl(output cfg, output start, output running, output stop);
  modport unit(input cfg, input start, input running, input stop);
endinterface
