// Per-pixel sums from the array

interface sqb_sum_if;
  import sqb_pkg::*;

  logic valid;
  pix_tag_t tag;
  logic signed [LANES-1:0][ACC_W-1:0] sum;

  modport array(output valid, output tag, output sum);
  modport post(input valid, input tag, input sum);
endinterface
