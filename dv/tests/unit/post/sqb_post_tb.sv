// Post-processing unit harness

module sqb_post_tb
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0] cfg_mode,
    input logic cfg_pool,
    input logic [8:0] cfg_cout,
    input logic [3:0] cfg_gout,
    input logic [GRP_W-1:0] cfg_groups,
    input logic [DIM_W-1:0] cfg_conv_w,
    input logic [DIM_W-1:0] cfg_conv_h,
    input logic [DIM_W-1:0] cfg_out_w,
    input logic [DIM_W-1:0] cfg_out_h,
    input logic [LIN_W:0] cfg_out_pitch,
    input logic cfg_dst,
    input logic cfg_cand,
    input logic job_frame_start,
    input logic [31:0] job_cand_base,
    input logic [7:0] job_scale,
    input logic job_start,
    input logic layer_start,
    input logic flush,
    input logic cand_restore,
    input logic frame_close,
    input logic [15:0] cand_thresh,
    input logic sum_valid,
    input logic [GRP_W-1:0] sum_group,
    input logic sum_slot,
    input logic [DIM_W-1:0] sum_ox,
    input logic [DIM_W-1:0] sum_oy,
    input logic sum_group_last,
    input logic sum_layer_last,
    input logic [LANES*ACC_W-1:0] sum_data,
    input logic tload_valid,
    input logic tload_slot,
    input logic [THR_AW-1:0] tload_thr,
    output logic tload_ready,
    output logic [1:0] tload_loaded,
    output logic [1:0] tload_released,
    input logic table_write,
    input logic [THR_AW-1:0] table_addr,
    input logic [THR_BITS-1:0] table_wdata,
    output logic dst_valid,
    input logic dst_ready,
    output logic dst_bank,
    output logic [SUB_BANKS-1:0] dst_enable,
    output logic [SUB_BANKS*LINE_W-1:0] dst_line,
    output logic [SUB_BANKS*WORD_BITS-1:0] dst_data,
    output logic [SUB_BANKS*WORD_BITS-1:0] dst_mask,
    output logic cand_req_valid,
    input logic cand_req_ready,
    output logic [AXI_AW-1:0] cand_req_addr,
    output logic [2:0] cand_req_beats,
    output logic [4*AXI_DW-1:0] cand_req_data,
    output logic [4*AXI_STRBW-1:0] cand_req_strb,
    input logic cand_done,
    input logic [1:0] cand_done_resp,
    output logic post_idle,
    output logic credit_ret,
    output logic [10:0] cand_count,
    output logic cand_trunc,
    output logic frame_open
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

  logic [THR_BITS-1:0] table_storage[THR_ENTRIES];
  logic [1:0] read_valid;
  logic [THR_BITS-1:0] read_data;

  // Drive the layer and job context
  always_comb begin
    layer_bus.cfg = '0;
    layer_bus.cfg.mode = mode_e'(cfg_mode);
    layer_bus.cfg.pool = cfg_pool;
    layer_bus.cfg.cout = cfg_cout;
    layer_bus.cfg.gout = cfg_gout;
    layer_bus.cfg.groups = cfg_groups;
    layer_bus.cfg.conv_w = cfg_conv_w;
    layer_bus.cfg.conv_h = cfg_conv_h;
    layer_bus.cfg.out_w = cfg_out_w;
    layer_bus.cfg.out_h = cfg_out_h;
    layer_bus.cfg.out_pitch = cfg_out_pitch;
    layer_bus.cfg.dst = cfg_dst;
    layer_bus.cfg.cand = cfg_cand;
    layer_bus.job = '0;
    layer_bus.job.frame_start = job_frame_start;
    layer_bus.job.cand_base = job_cand_base;
    layer_bus.job.scale = job_scale;
  end
  assign layer_bus.job_start = job_start;
  assign layer_bus.layer_start = layer_start;
  assign layer_bus.flush = flush;
  assign layer_bus.cand_restore = cand_restore;
  assign layer_bus.frame_close = frame_close;
  assign ctrl_bus.cand_thresh = cand_thresh;

  // Drive the sums
  assign sum_bus.valid = sum_valid;
  assign sum_bus.tag.group = sum_group;
  assign sum_bus.tag.slot = sum_slot;
  assign sum_bus.tag.ox = sum_ox;
  assign sum_bus.tag.oy = sum_oy;
  assign sum_bus.tag.group_last = sum_group_last;
  assign sum_bus.tag.layer_last = sum_layer_last;
  assign sum_bus.sum = sum_data;

  // Drive threshold loads
  assign tload_bus.valid = tload_valid;
  assign tload_bus.slot = tload_slot;
  assign tload_bus.thr = tload_thr;
  assign tload_bus.addr = '0;
  assign tload_bus.rows = '0;
  assign tload_ready = tload_bus.ready;
  assign tload_loaded = tload_bus.loaded;
  assign tload_released = tload_bus.released;

  // Model the threshold table with its fixed two-cycle read
  always_ff @(posedge clk) begin
    if (table_write) begin
      table_storage[table_addr] <= table_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[0], thr_bus.req};
    end
    if (thr_bus.req) begin
      read_data <= table_storage[thr_bus.addr];
    end
    thr_bus.rdata <= read_data;
  end
  assign thr_bus.rvalid = read_valid[1];

  // Connect the destination port
  assign dst_valid = dst_bus.valid;
  assign dst_bus.ready = dst_ready;
  assign dst_bus.idle = 1'b1;
  assign dst_bank = dst_bus.bank;
  assign dst_enable = dst_bus.enable;
  assign dst_line = dst_bus.line;
  assign dst_data = dst_bus.data;
  assign dst_mask = dst_bus.mask;

  // Connect the candidate DMA port
  assign cand_req_valid = cand_bus.req_valid;
  assign cand_bus.req_ready = cand_req_ready;
  assign cand_req_addr = cand_bus.req_addr;
  assign cand_req_beats = cand_bus.req_beats;
  assign cand_req_data = cand_bus.req_data;
  assign cand_req_strb = cand_bus.req_strb;
  assign cand_bus.done = cand_done;
  assign cand_bus.done_resp = cand_done_resp;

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

  assign post_idle  = layer_bus.post_idle;
  assign credit_ret = layer_bus.credit_ret;
  assign cand_count = layer_bus.cand_count;
  assign cand_trunc = layer_bus.cand_trunc;
  assign frame_open = ctrl_bus.frame_open;
endmodule
