// Frame queue head

interface sqb_hdr_queue_if;
  import sqb_hdr_pkg::*;

  logic   valid;
  logic   ready;
  frame_t frame;

  modport regs(output valid, output frame, input ready);
  modport ctrl(input valid, input frame, output ready);
endinterface
