// Weight chunk row into the array

interface sqb_wrow_if;
  import sqb_pkg::*;

  logic valid;
  logic [LANES-1:0][VEC_BITS-1:0] data;

  modport wbuf(output valid, output data);
  modport array(input valid, input data);
endinterface
