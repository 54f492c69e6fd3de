// Scratchpad unit harness

module sqb_spad_tb
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] cfg_mode,
    input logic [2:0] cfg_k,
    input logic [1:0] cfg_s,
    input logic [1:0] cfg_pad,
    input logic [3:0] cfg_gin,
    input logic [GRP_W-1:0] cfg_groups,
    input logic [6:0] cfg_window_words,
    input logic cfg_src,
    input logic cfg_dst,
    input logic [DIM_W-1:0] cfg_in_w,
    input logic [DIM_W-1:0] cfg_in_h,
    input logic [LIN_W:0] cfg_in_pitch,
    input logic [DIM_W-1:0] cfg_conv_w,
    input logic [DIM_W-1:0] cfg_conv_h,
    input logic [7:0] cfg_ring_pitch,
    input logic [31:0] job_frame_base,
    input logic [31:0] job_line_stride,
    input logic layer_start,
    input logic flush,
    output logic spad_ready,
    output logic [15:0] luma_rows,
    output logic spad_idle,
    input logic issue_valid,
    input logic [GRP_W-1:0] issue_group,
    input logic [DIM_W-1:0] issue_ox,
    input logic [DIM_W-1:0] issue_oy,
    input logic [CHUNK_W-1:0] issue_chunk,
    input logic issue_first,
    input logic issue_last,
    output logic vec_valid,
    output logic [GRP_W-1:0] vec_group,
    output logic [DIM_W-1:0] vec_ox,
    output logic [DIM_W-1:0] vec_oy,
    output logic [CHUNK_W-1:0] vec_chunk,
    output logic [VEC_BITS-1:0] vec_data,
    output logic [VEC_WORDS-1:0] vec_live,
    output logic [VW_W-1:0] vec_live_count,
    output logic [SEGS*SEG_CNT_W-1:0] vec_ones,
    input logic dst_valid,
    output logic dst_ready,
    input logic dst_bank,
    input logic [SUB_BANKS-1:0] dst_enable,
    input logic [SUB_BANKS*LINE_W-1:0] dst_line,
    input logic [SUB_BANKS*WORD_BITS-1:0] dst_data,
    input logic [SUB_BANKS*WORD_BITS-1:0] dst_mask,
    output logic dst_idle,
    input logic dbg_req,
    input logic dbg_write,
    input logic [15:0] dbg_addr,
    input logic [WORD_BITS-1:0] dbg_wdata,
    output logic dbg_rvalid,
    output logic [WORD_BITS-1:0] dbg_rdata,
    output logic luma_req_valid,
    input logic luma_req_ready,
    output logic [AXI_AW-1:0] luma_req_addr,
    output logic [REQ_BEATS_W-1:0] luma_req_beats,
    input logic luma_rsp_valid,
    input logic [AXI_DW-1:0] luma_rsp_data
);
  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_vec_if vec_bus ();
  sqb_dst_if dst_bus ();
  sqb_dbg_if dbg_bus ();
  sqb_dma_rd_if luma_bus ();

  // Drive the layer and job context
  always_comb begin
    layer_bus.cfg = '0;
    layer_bus.cfg.mode = mode_e'(cfg_mode);
    layer_bus.cfg.k = cfg_k;
    layer_bus.cfg.s = cfg_s;
    layer_bus.cfg.pad = cfg_pad;
    layer_bus.cfg.gin = cfg_gin;
    layer_bus.cfg.groups = cfg_groups;
    layer_bus.cfg.window_words = cfg_window_words;
    layer_bus.cfg.src = cfg_src;
    layer_bus.cfg.dst = cfg_dst;
    layer_bus.cfg.in_w = cfg_in_w;
    layer_bus.cfg.in_h = cfg_in_h;
    layer_bus.cfg.in_pitch = cfg_in_pitch;
    layer_bus.cfg.conv_w = cfg_conv_w;
    layer_bus.cfg.conv_h = cfg_conv_h;
    layer_bus.cfg.ring_pitch = cfg_ring_pitch;
    layer_bus.job = '0;
    layer_bus.job.frame_base = job_frame_base;
    layer_bus.job.line_stride = job_line_stride;
  end
  assign layer_bus.job_start = 1'b0;
  assign layer_bus.layer_start = layer_start;
  assign layer_bus.flush = flush;
  assign spad_ready = layer_bus.spad_ready;
  assign luma_rows = layer_bus.luma_rows;
  assign spad_idle = layer_bus.spad_idle;

  // Drive the issue stream
  always_comb begin
    issue_bus.valid = issue_valid;
    issue_bus.cmd = '0;
    issue_bus.cmd.group = issue_group;
    issue_bus.cmd.ox = issue_ox;
    issue_bus.cmd.oy = issue_oy;
    issue_bus.cmd.chunk = issue_chunk;
    issue_bus.cmd.first = issue_first;
    issue_bus.cmd.last = issue_last;
  end

  // Flatten the vector
  assign vec_valid = vec_bus.valid;
  assign vec_group = vec_bus.cmd.group;
  assign vec_ox = vec_bus.cmd.ox;
  assign vec_oy = vec_bus.cmd.oy;
  assign vec_chunk = vec_bus.cmd.chunk;
  assign vec_data = vec_bus.data;
  assign vec_live = vec_bus.live;
  assign vec_live_count = vec_bus.live_count;
  assign vec_ones = vec_bus.ones;

  // Drive the destination and debug ports
  assign dst_bus.valid = dst_valid;
  assign dst_bus.bank = dst_bank;
  assign dst_bus.enable = dst_enable;
  assign dst_bus.line = dst_line;
  assign dst_bus.data = dst_data;
  assign dst_bus.mask = dst_mask;
  assign dst_ready = dst_bus.ready;
  assign dst_idle = dst_bus.idle;
  assign dbg_bus.req = dbg_req;
  assign dbg_bus.write = dbg_write;
  assign dbg_bus.addr = dbg_addr;
  assign dbg_bus.wdata = dbg_wdata;
  assign dbg_rvalid = dbg_bus.rvalid;
  assign dbg_rdata = dbg_bus.rdata;

  // Connect the luma read port
  assign luma_req_valid = luma_bus.req_valid;
  assign luma_req_addr = luma_bus.req_addr;
  assign luma_req_beats = luma_bus.req_beats;
  assign luma_bus.req_ready = luma_req_ready;
  assign luma_bus.rsp_valid = luma_rsp_valid;
  assign luma_bus.rsp_data = luma_rsp_data;
  assign luma_bus.done = 1'b0;
  assign luma_bus.done_err = 1'b0;
  assign luma_bus.done_resp = RESP_OKAY;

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
endmodule
