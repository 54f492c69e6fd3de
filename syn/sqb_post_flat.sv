// Post-processing with flat ports

module sqb_post_flat
  import sqb_pkg::*;
#(
    localparam int unsigned WR_BEATS = 4
) (
    input logic clk,
    input logic rst_n,

    // Layer context and status
    input  layer_t          layer_cfg,
    input  job_ctx_t        layer_job,
    input  logic            layer_job_start,
    input  logic            layer_start,
    input  logic            layer_flush,
    input  logic            cand_restore,
    input  logic            frame_close,
    output logic            post_idle,
    output logic     [10:0] cand_count,
    output logic            cand_trunc,
    output logic            credit_ret,

    // Host control
    input  logic signed [15:0] ctrl_cand_thresh,
    output logic               ctrl_frame_open,

    // Sums from the array
    input logic sum_valid,
    input pix_tag_t sum_tag,
    input logic signed [LANES-1:0][ACC_W-1:0] sum_data,

    // Threshold group loads
    input logic tload_valid,
    output logic tload_ready,
    input logic tload_slot,
    input logic [31:0] tload_addr,
    input logic [CHUNK_W-1:0] tload_rows,
    input logic [THR_AW-1:0] tload_thr,
    output logic [1:0] tload_loaded,
    output logic [1:0] tload_released,

    // Threshold table reads
    output logic                thr_req,
    output logic [  THR_AW-1:0] thr_addr,
    input  logic                thr_rvalid,
    input  logic [THR_BITS-1:0] thr_rdata,

    // Destination bank writes
    output logic dst_valid,
    input logic dst_ready,
    output logic dst_bank,
    output logic [SUB_BANKS-1:0] dst_enable,
    output logic [SUB_BANKS-1:0][LINE_W-1:0] dst_line,
    output logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_data,
    output logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_mask,
    input logic dst_idle,

    // Candidate writes
    output logic cand_wr_req_valid,
    input logic cand_wr_req_ready,
    output logic [AXI_AW-1:0] cand_wr_req_addr,
    output logic [2:0] cand_wr_req_beats,
    output logic [WR_BEATS-1:0][AXI_DW-1:0] cand_wr_req_data,
    output logic [WR_BEATS-1:0][AXI_STRBW-1:0] cand_wr_req_strb,
    input logic cand_wr_done,
    input logic [1:0] cand_wr_done_resp
);

  sqb_layer_if layer_bus ();
  sqb_ctrl_if ctrl_bus ();
  sqb_sum_if sum_bus ();
  sqb_wload_if tload_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(THR_AW),
      .DATA_W(THR_BITS)
  ) thr_bus ();
  sqb_dst_if dst_bus ();
  sqb_dma_wr_if cand_bus ();

  // Drive the unit inputs
  assign layer_bus.cfg = layer_cfg;
  assign layer_bus.job = layer_job;
  assign layer_bus.job_start = layer_job_start;
  assign layer_bus.layer_start = layer_start;
  assign layer_bus.flush = layer_flush;
  assign layer_bus.cand_restore = cand_restore;
  assign layer_bus.frame_close = frame_close;
  assign ctrl_bus.cand_thresh = ctrl_cand_thresh;
  assign sum_bus.valid = sum_valid;
  assign sum_bus.tag = sum_tag;
  assign sum_bus.sum = sum_data;
  assign tload_bus.valid = tload_valid;
  assign tload_bus.slot = tload_slot;
  assign tload_bus.addr = tload_addr;
  assign tload_bus.rows = tload_rows;
  assign tload_bus.thr = tload_thr;
  assign thr_bus.rvalid = thr_rvalid;
  assign thr_bus.rdata = thr_rdata;
  assign dst_bus.ready = dst_ready;
  assign dst_bus.idle = dst_idle;
  assign cand_bus.req_ready = cand_wr_req_ready;
  assign cand_bus.done = cand_wr_done;
  assign cand_bus.done_resp = cand_wr_done_resp;

  sqb_post u_post (
      .clk    (clk),
      .rst_n  (rst_n),
      .layer  (layer_bus.post),
      .ctrl   (ctrl_bus.post),
      .sum    (sum_bus.post),
      .tload  (tload_bus.unit),
      .thr_rd (thr_bus.client),
      .dst    (dst_bus.post),
      .cand_wr(cand_bus.client)
  );

  // Return the unit outputs
  assign post_idle = layer_bus.post_idle;
  assign cand_count = layer_bus.cand_count;
  assign cand_trunc = layer_bus.cand_trunc;
  assign credit_ret = layer_bus.credit_ret;
  assign ctrl_frame_open = ctrl_bus.frame_open;
  assign tload_ready = tload_bus.ready;
  assign tload_loaded = tload_bus.loaded;
  assign tload_released = tload_bus.released;
  assign thr_req = thr_bus.req;
  assign thr_addr = thr_bus.addr;
  assign dst_valid = dst_bus.valid;
  assign dst_bank = dst_bus.bank;
  assign dst_enable = dst_bus.enable;
  assign dst_line = dst_bus.line;
  assign dst_data = dst_bus.data;
  assign dst_mask = dst_bus.mask;
  assign cand_wr_req_valid = cand_bus.req_valid;
  assign cand_wr_req_addr = cand_bus.req_addr;
  assign cand_wr_req_beats = cand_bus.req_beats;
  assign cand_wr_req_data = cand_bus.req_data;
  assign cand_wr_req_strb = cand_bus.req_strb;
endmodule
