// Gathered vector into the array

interface sqb_vec_if;
  import sqb_pkg::*;

  logic valid;
  issue_t cmd;
  logic [VEC_BITS-1:0] data;
  logic [VEC_WORDS-1:0] live;
  logic [VW_W-1:0] live_count;
  logic [SEGS-1:0][SEG_CNT_W-1:0] ones;

  modport gather(
      output valid,
      output cmd,
      output data,
      output live,
      output live_count,
      output ones
  );
  modport array(input valid, input cmd, input data, input live, input live_count, input ones);
endinterface
