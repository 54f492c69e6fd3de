// Scratchpad with flat ports

module sqb_spad_flat
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Layer context
    input  layer_t          layer_cfg,
    input  job_ctx_t        layer_job,
    input  logic            layer_job_start,
    input  logic            layer_start,
    input  logic            layer_flush,
    output logic            spad_ready,
    output logic     [15:0] luma_rows,
    output logic            spad_idle,

    // Issue stream
    input logic   issue_valid,
    input issue_t issue_cmd,

    // Gathered vectors
    output logic vec_valid,
    output issue_t vec_cmd,
    output logic [VEC_BITS-1:0] vec_data,
    output logic [VEC_WORDS-1:0] vec_live,
    output logic [VW_W-1:0] vec_live_count,
    output logic [SEGS-1:0][SEG_CNT_W-1:0] vec_ones,

    // Destination writes
    input logic dst_valid,
    output logic dst_ready,
    input logic dst_bank,
    input logic [SUB_BANKS-1:0] dst_enable,
    input logic [SUB_BANKS-1:0][LINE_W-1:0] dst_line,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_data,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_mask,
    output logic dst_idle,

    // Debug window
    input logic dbg_req,
    input logic dbg_write,
    input logic [15:0] dbg_addr,
    input logic [WORD_BITS-1:0] dbg_wdata,
    output logic dbg_rvalid,
    output logic [WORD_BITS-1:0] dbg_rdata,

    // Luma reads
    output logic luma_req_valid,
    input logic luma_req_ready,
    output logic [AXI_AW-1:0] luma_req_addr,
    output logic [REQ_BEATS_W-1:0] luma_req_beats,
    input logic luma_rsp_valid,
    input logic [AXI_DW-1:0] luma_rsp_data,
    input logic luma_done,
    input logic luma_done_err,
    input logic [1:0] luma_done_resp
);

  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_vec_if vec_bus ();
  sqb_dst_if dst_bus ();
  sqb_dbg_if dbg_bus ();
  sqb_dma_rd_if luma_bus ();

  // Drive the unit inputs
  assign layer_bus.cfg = layer_cfg;
  assign layer_bus.job = layer_job;
  assign layer_bus.job_start = layer_job_start;
  assign layer_bus.layer_start = layer_start;
  assign layer_bus.flush = layer_flush;
  assign issue_bus.valid = issue_valid;
  assign issue_bus.cmd = issue_cmd;
  assign dst_bus.valid = dst_valid;
  assign dst_bus.bank = dst_bank;
  assign dst_bus.enable = dst_enable;
  assign dst_bus.line = dst_line;
  assign dst_bus.data = dst_data;
  assign dst_bus.mask = dst_mask;
  assign dbg_bus.req = dbg_req;
  assign dbg_bus.write = dbg_write;
  assign dbg_bus.addr = dbg_addr;
  assign dbg_bus.wdata = dbg_wdata;
  assign luma_bus.req_ready = luma_req_ready;
  assign luma_bus.rsp_valid = luma_rsp_valid;
  assign luma_bus.rsp_data = luma_rsp_data;
  assign luma_bus.done = luma_done;
  assign luma_bus.done_err = luma_done_err;
  assign luma_bus.done_resp = luma_done_resp;

  sqb_spad u_spad (
      .clk    (clk),
      .rst_n  (rst_n),
      .layer  (layer_bus.spad),
      .issue  (issue_bus.sink),
      .vec    (vec_bus.gather),
      .dst    (dst_bus.spad),
      .dbg    (dbg_bus.spad),
      .luma_rd(luma_bus.client)
  );

  // Return the unit outputs
  assign spad_ready = layer_bus.spad_ready;
  assign luma_rows = layer_bus.luma_rows;
  assign spad_idle = layer_bus.spad_idle;
  assign vec_valid = vec_bus.valid;
  assign vec_cmd = vec_bus.cmd;
  assign vec_data = vec_bus.data;
  assign vec_live = vec_bus.live;
  assign vec_live_count = vec_bus.live_count;
  assign vec_ones = vec_bus.ones;
  assign dst_ready = dst_bus.ready;
  assign dst_idle = dst_bus.idle;
  assign dbg_rvalid = dbg_bus.rvalid;
  assign dbg_rdata = dbg_bus.rdata;
  assign luma_req_valid = luma_bus.req_valid;
  assign luma_req_addr = luma_bus.req_addr;
  assign luma_req_beats = luma_bus.req_beats;
endmodule
