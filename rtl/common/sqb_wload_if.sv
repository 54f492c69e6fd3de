// Weight and threshold group loads

interface sqb_wload_if;
  import sqb_pkg::*;

  logic valid;
  logic ready;
  logic slot;
  logic [31:0] addr;
  logic [CHUNK_W-1:0] rows;
  logic [THR_AW-1:0] thr;
  logic [1:0] loaded;
  logic [1:0] released;

  modport seq(
      output valid,
      output slot,
      output addr,
      output rows,
      output thr,
      input ready,
      input loaded,
      input released
  );
  modport unit(
      input valid,
      input slot,
      input addr,
      input rows,
      input thr,
      output ready,
      output loaded,
      output released
  );
endinterface
