// Side-information records to mode decision, one per macroblock in raster order

interface sqb_enc_side_if;
  import sqb_enc_pkg::*;

  logic valid;
  logic ready;
  side_rec_t rec;

  modport fetch(output valid, input ready, output rec);
  modport decide(input valid, output ready, input rec);
endinterface
