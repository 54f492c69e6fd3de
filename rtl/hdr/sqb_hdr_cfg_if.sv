// Running frame settings

interface sqb_hdr_cfg_if;
  import sqb_hdr_pkg::*;

  frame_t frame;
  logic   start;
  logic   active;

  modport ctrl(output frame, output start, output active);
  modport unit(input frame, input start, input active);
endinterface
