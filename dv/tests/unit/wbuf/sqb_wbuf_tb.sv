// Weight buffer testbench harness

module sqb_wbuf_tb
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Layer
    input  logic flush,
    input  logic plane_mode,
    output logic wbuf_idle,

    // Issue stream
    input logic issue_valid,
    input logic issue_slot,
    input logic [CHUNK_W-1:0] issue_chunk,
    input logic issue_group_last,

    // Loads
    input logic load_valid,
    output logic load_ready,
    input logic load_slot,
    input logic [31:0] load_addr,
    input logic [CHUNK_W-1:0] load_rows,
    output logic [1:0] loaded,
    output logic [1:0] released,

    // Weight reads
    output logic req_valid,
    input logic req_ready,
    output logic [AXI_AW-1:0] req_addr,
    output logic [REQ_BEATS_W-1:0] req_beats,
    input logic rsp_valid,
    input logic [AXI_DW-1:0] rsp_data,
    input logic done,
    input logic done_err,
    input logic [1:0] done_resp,

    // Rows
    output logic wrow_valid,
    output logic [LANES*VEC_BITS-1:0] wrow_data,

    // Build
    output logic [7:0] build_lanes,
    output logic [9:0] build_vec_bits,
    output logic [7:0] build_rows
);
  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_wload_if wload_bus ();
  sqb_dma_rd_if wt_bus ();
  sqb_wrow_if wrow_bus ();

  // Layer
  always_comb begin
    layer_bus.cfg = '0;
    layer_bus.cfg.mode = plane_mode ? MODE_PLANE : MODE_BIN;
  end
  assign layer_bus.job_start = 1'b0;
  assign layer_bus.layer_start = 1'b0;
  assign layer_bus.flush = flush;
  assign wbuf_idle = layer_bus.wbuf_idle;

  // Issue stream
  assign issue_bus.valid = issue_valid;
  always_comb begin
    issue_bus.cmd = '0;
    issue_bus.cmd.slot = issue_slot;
    issue_bus.cmd.chunk = issue_chunk;
    issue_bus.cmd.group_last = issue_group_last;
  end

  // Loads
  assign wload_bus.valid = load_valid;
  assign wload_bus.slot = load_slot;
  assign wload_bus.addr = load_addr;
  assign wload_bus.rows = load_rows;
  assign wload_bus.thr = '0;
  assign load_ready = wload_bus.ready;
  assign loaded = wload_bus.loaded;
  assign released = wload_bus.released;

  // Weight reads
  assign req_valid = wt_bus.req_valid;
  assign req_addr = wt_bus.req_addr;
  assign req_beats = wt_bus.req_beats;
  assign wt_bus.req_ready = req_ready;
  assign wt_bus.rsp_valid = rsp_valid;
  assign wt_bus.rsp_data = rsp_data;
  assign wt_bus.done = done;
  assign wt_bus.done_err = done_err;
  assign wt_bus.done_resp = done_resp;

  // Rows
  assign wrow_valid = wrow_bus.valid;
  assign wrow_data = wrow_bus.data;

  // Build
  assign build_lanes = 8'(LANES);
  assign build_vec_bits = 10'(VEC_BITS);
  assign build_rows = 8'(WBUF_ROWS);

  sqb_wbuf u_wbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .layer(layer_bus.wbuf),
      .issue(issue_bus.sink),
      .wload(wload_bus.unit),
      .wt_rd(wt_bus.client),
      .wrow (wrow_bus.wbuf)
  );
endmodule
