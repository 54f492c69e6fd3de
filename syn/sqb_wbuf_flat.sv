// Weight buffer with flat ports

module sqb_wbuf_flat
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Layer context
    input  layer_t layer_cfg,
    input  logic   layer_job_start,
    input  logic   layer_start,
    input  logic   layer_flush,
    output logic   wbuf_idle,

    // Issue stream
    input logic   issue_valid,
    input issue_t issue_cmd,

    // Group loads
    input logic wload_valid,
    output logic wload_ready,
    input logic wload_slot,
    input logic [31:0] wload_addr,
    input logic [CHUNK_W-1:0] wload_rows,
    input logic [THR_AW-1:0] wload_thr,
    output logic [1:0] wload_loaded,
    output logic [1:0] wload_released,

    // Weight reads
    output logic wt_req_valid,
    input logic wt_req_ready,
    output logic [AXI_AW-1:0] wt_req_addr,
    output logic [REQ_BEATS_W-1:0] wt_req_beats,
    input logic wt_rsp_valid,
    input logic [AXI_DW-1:0] wt_rsp_data,
    input logic wt_done,
    input logic wt_done_err,
    input logic [1:0] wt_done_resp,

    // Weight rows into the array
    output logic wrow_valid,
    output logic [LANES-1:0][VEC_BITS-1:0] wrow_data
);

  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_wload_if wload_bus ();
  sqb_dma_rd_if wt_bus ();
  sqb_wrow_if wrow_bus ();

  // Drive the unit inputs
  assign layer_bus.cfg = layer_cfg;
  assign layer_bus.job_start = layer_job_start;
  assign layer_bus.layer_start = layer_start;
  assign layer_bus.flush = layer_flush;
  assign issue_bus.valid = issue_valid;
  assign issue_bus.cmd = issue_cmd;
  assign wload_bus.valid = wload_valid;
  assign wload_bus.slot = wload_slot;
  assign wload_bus.addr = wload_addr;
  assign wload_bus.rows = wload_rows;
  assign wload_bus.thr = wload_thr;
  assign wt_bus.req_ready = wt_req_ready;
  assign wt_bus.rsp_valid = wt_rsp_valid;
  assign wt_bus.rsp_data = wt_rsp_data;
  assign wt_bus.done = wt_done;
  assign wt_bus.done_err = wt_done_err;
  assign wt_bus.done_resp = wt_done_resp;

  sqb_wbuf u_wbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .layer(layer_bus.wbuf),
      .issue(issue_bus.sink),
      .wload(wload_bus.unit),
      .wt_rd(wt_bus.client),
      .wrow (wrow_bus.wbuf)
  );

  // Return the unit outputs
  assign wbuf_idle = layer_bus.wbuf_idle;
  assign wload_ready = wload_bus.ready;
  assign wload_loaded = wload_bus.loaded;
  assign wload_released = wload_bus.released;
  assign wt_req_valid = wt_bus.req_valid;
  assign wt_req_addr = wt_bus.req_addr;
  assign wt_req_beats = wt_bus.req_beats;
  assign wrow_valid = wrow_bus.valid;
  assign wrow_data = wrow_bus.data;
endmodule
