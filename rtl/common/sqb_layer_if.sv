// Layer and job context broadcast, teardown and unit status

interface sqb_layer_if;
  import sqb_pkg::*;

  layer_t cfg;
  job_ctx_t job;
  logic job_start;
  logic layer_start;
  logic flush;
  logic spad_ready;
  logic [15:0] luma_rows;
  logic spad_idle;
  logic wbuf_idle;
  logic array_idle;
  logic post_idle;
  logic dma_idle;
  logic cand_restore;
  logic frame_close;
  logic [10:0] cand_count;
  logic cand_trunc;
  logic credit_ret;

  modport seq(
      output cfg,
      output job,
      output job_start,
      output layer_start,
      output flush,
      output cand_restore,
      output frame_close,
      input spad_ready,
      input luma_rows,
      input spad_idle,
      input wbuf_idle,
      input array_idle,
      input post_idle,
      input dma_idle,
      input cand_count,
      input cand_trunc,
      input credit_ret
  );
  modport spad(
      input cfg,
      input job,
      input job_start,
      input layer_start,
      input flush,
      output spad_ready,
      output luma_rows,
      output spad_idle
  );
  modport wbuf(input cfg, input job_start, input layer_start, input flush, output wbuf_idle);
  modport array(input cfg, input layer_start, input flush, output array_idle);
  modport post(
      input cfg,
      input job,
      input job_start,
      input layer_start,
      input flush,
      input cand_restore,
      input frame_close,
      output post_idle,
      output cand_count,
      output cand_trunc,
      output credit_ret
  );
  modport dma(input flush, output dma_idle);
endinterface
