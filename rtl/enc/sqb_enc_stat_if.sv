// Per-macroblock results and counter events to the host port

interface sqb_enc_stat_if;
  import sqb_enc_pkg::*;

  // Mode decision, once per macroblock
  logic mb_valid;
  mb_kind_e mb_kind;
  logic [COST_W-1:0] mb_cost;
  logic dropped;

  // Entropy coder and stream writer
  logic wait_stream;
  logic [AXI_AW-1:0] stream_bytes;

  modport decide(output mb_valid, output mb_kind, output mb_cost, output dropped);
  modport coder(output wait_stream);
  modport stream(output stream_bytes);
  modport regs(
      input mb_valid,
      input mb_kind,
      input mb_cost,
      input dropped,
      input wait_stream,
      input stream_bytes
  );
endinterface
