// Sequencer unit testbench

module sqb_seq_tb
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Opcode table writes
    input logic opc_we,
    input logic [OPC_AW-1:0] opc_waddr,
    input logic [OPC_BITS-1:0] opc_wdata,

    // Job offer
    input logic job_valid,
    output logic job_ready,
    input logic [7:0] job_index,
    input logic job_read_err,
    input logic [1:0] job_resp,
    input logic [3:0] job_fault,
    input logic [15:0] job_width,
    input logic [15:0] job_height,
    input logic [7:0] job_table_start,
    input logic job_frame_start,
    input logic [7:0] job_scale,
    input logic [31:0] job_cand_base,

    // Events
    output logic evt_valid,
    input logic evt_ready,
    output logic [29:0] evt_data,
    input logic evt_space,

    // Control
    input logic enable,
    input logic abort,
    input logic quiesce,
    input logic [31:0] wt_base,
    input logic frame_open,
    output logic busy,
    output logic halted,
    output logic perf_start,
    output logic perf_run,
    output logic perf_issue,
    output logic [STALL_CAUSES-1:0] perf_stall,
    output logic perf_layer_end,
    output logic [5:0] perf_layer_index,
    output logic [31:0] perf_layer_cycles,
    output logic perf_gap_valid,
    output logic [31:0] perf_gap,

    // Layer broadcast
    output logic job_start,
    output logic layer_start,
    output logic flush,
    output logic cand_restore,
    output logic frame_close,
    output logic [1:0] cfg_mode,
    output logic [5:0] cfg_index,
    output logic [2:0] cfg_k,
    output logic [1:0] cfg_s,
    output logic cfg_pool,
    output logic [8:0] cfg_cin,
    output logic [8:0] cfg_cout,
    output logic [3:0] cfg_gin,
    output logic [3:0] cfg_gout,
    output logic [GRP_W-1:0] cfg_groups,
    output logic [CHUNK_W-1:0] cfg_chunks,
    output logic cfg_src,
    output logic cfg_dst,
    output logic [DIM_W-1:0] cfg_in_w,
    output logic [DIM_W-1:0] cfg_in_h,
    output logic [LIN_W:0] cfg_in_pitch,
    output logic [DIM_W-1:0] cfg_conv_w,
    output logic [DIM_W-1:0] cfg_conv_h,
    output logic [DIM_W-1:0] cfg_out_w,
    output logic [DIM_W-1:0] cfg_out_h,
    output logic [LIN_W:0] cfg_out_pitch,
    output logic [7:0] cfg_ring_pitch,
    output logic [31:0] cfg_wt_addr,
    output logic [THR_AW-1:0] cfg_thr,
    output logic cfg_last,
    output logic [7:0] ctx_index,
    output logic [DIM_W-1:0] ctx_width,

    // Responder settings
    input logic [7:0] spad_delay,
    input logic [15:0] luma_rows,
    input logic [7:0] credit_delay,
    input logic credit_hold,
    input logic [9:0] load_delay,
    input logic [9:0] thr_delay,
    input logic post_hold,
    input logic [6:0] thr_release_lag,
    input logic [10:0] cand_count,
    input logic cand_trunc,

    // Issue stream
    output logic issue_valid,
    output logic [GRP_W-1:0] issue_group,
    output logic issue_slot,
    output logic [DIM_W-1:0] issue_ox,
    output logic [DIM_W-1:0] issue_oy,
    output logic [CHUNK_W-1:0] issue_chunk,
    output logic issue_first,
    output logic issue_last,
    output logic issue_group_last,
    output logic issue_layer_last,

    // Loads
    output logic wload_valid,
    output logic wload_ready,
    output logic wload_slot,
    output logic [31:0] wload_addr,
    output logic [CHUNK_W-1:0] wload_rows,
    output logic tload_valid,
    output logic tload_ready,
    output logic tload_slot,
    output logic [THR_AW-1:0] tload_thr,
    output logic [1:0] wload_loaded,
    output logic [1:0] tload_loaded,
    output logic [1:0] wload_released,
    output logic [1:0] tload_released,

    // Errors
    input logic err_valid,
    input logic [2:0] err_client,
    input logic [1:0] err_resp,

    output logic spad_ready,
    output logic idle_all
);
  localparam int unsigned DELAY_MAX = 64;
  localparam int unsigned WBUF_RELEASE = GATHER_LAT;
  localparam int unsigned POST_RELEASE = GATHER_LAT + 8;
  localparam int unsigned DRAIN_LAT = GATHER_LAT + 6;
  localparam int unsigned LAG_MAX = 127;
  localparam int unsigned RELEASE_DEPTH = POST_RELEASE + LAG_MAX;

  sqb_job_if job_bus ();
  sqb_ctrl_if ctrl_bus ();
  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_wload_if wload_bus ();
  sqb_wload_if tload_bus ();
  sqb_dma_err_if dma_err_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(OPC_AW),
      .DATA_W(OPC_BITS)
  ) opc_bus ();

  sqb_seq dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (job_bus.seq),
      .ctrl   (ctrl_bus.seq),
      .opc_rd (opc_bus.client),
      .layer  (layer_bus.seq),
      .issue  (issue_bus.seq),
      .wload  (wload_bus.seq),
      .tload  (tload_bus.seq),
      .dma_err(dma_err_bus.seq)
  );

  // Job and events
  assign job_bus.job_valid = job_valid;
  assign job_ready = job_bus.job_ready;
  always_comb begin
    job_bus.job = '0;
    job_bus.job.index = job_index;
    job_bus.job.read_err = job_read_err;
    job_bus.job.resp = job_resp;
    job_bus.job.fault = desc_fault_e'(job_fault);
    job_bus.job.desc.width = job_width;
    job_bus.job.desc.height = job_height;
    job_bus.job.desc.table_start = job_table_start;
    job_bus.job.desc.frame_start = job_frame_start;
    job_bus.job.desc.scale = job_scale;
    job_bus.job.desc.cand_base = job_cand_base;
  end
  assign evt_valid = job_bus.evt_valid;
  assign evt_data = job_bus.evt_data;
  assign job_bus.evt_ready = evt_ready;
  assign job_bus.evt_space = evt_space;

  // Control
  assign ctrl_bus.enable = enable;
  assign ctrl_bus.abort = abort;
  assign ctrl_bus.quiesce = quiesce;
  assign ctrl_bus.wt_base = wt_base;
  assign ctrl_bus.cand_thresh = '0;
  assign ctrl_bus.frame_open = frame_open;
  assign ctrl_bus.axi_idle = 1'b1;
  assign busy = ctrl_bus.busy;
  assign halted = ctrl_bus.halted;
  assign perf_start = ctrl_bus.perf_start;
  assign perf_run = ctrl_bus.perf_run;
  assign perf_issue = ctrl_bus.perf_issue;
  assign perf_stall = ctrl_bus.perf_stall;
  assign perf_layer_end = ctrl_bus.perf_layer_end;
  assign perf_layer_index = ctrl_bus.perf_layer_index;
  assign perf_layer_cycles = ctrl_bus.perf_layer_cycles;
  assign perf_gap_valid = ctrl_bus.perf_gap_valid;
  assign perf_gap = ctrl_bus.perf_gap;

  // Layer context
  assign job_start = layer_bus.job_start;
  assign layer_start = layer_bus.layer_start;
  assign flush = layer_bus.flush;
  assign cand_restore = layer_bus.cand_restore;
  assign frame_close = layer_bus.frame_close;
  assign cfg_mode = layer_bus.cfg.mode;
  assign cfg_index = layer_bus.cfg.index;
  assign cfg_k = layer_bus.cfg.k;
  assign cfg_s = layer_bus.cfg.s;
  assign cfg_pool = layer_bus.cfg.pool;
  assign cfg_cin = layer_bus.cfg.cin;
  assign cfg_cout = layer_bus.cfg.cout;
  assign cfg_gin = layer_bus.cfg.gin;
  assign cfg_gout = layer_bus.cfg.gout;
  assign cfg_groups = layer_bus.cfg.groups;
  assign cfg_chunks = layer_bus.cfg.chunks;
  assign cfg_src = layer_bus.cfg.src;
  assign cfg_dst = layer_bus.cfg.dst;
  assign cfg_in_w = layer_bus.cfg.in_w;
  assign cfg_in_h = layer_bus.cfg.in_h;
  assign cfg_in_pitch = layer_bus.cfg.in_pitch;
  assign cfg_conv_w = layer_bus.cfg.conv_w;
  assign cfg_conv_h = layer_bus.cfg.conv_h;
  assign cfg_out_w = layer_bus.cfg.out_w;
  assign cfg_out_h = layer_bus.cfg.out_h;
  assign cfg_out_pitch = layer_bus.cfg.out_pitch;
  assign cfg_ring_pitch = layer_bus.cfg.ring_pitch;
  assign cfg_wt_addr = layer_bus.cfg.wt_addr;
  assign cfg_thr = layer_bus.cfg.thr;
  assign cfg_last = layer_bus.cfg.last;
  assign ctx_index = layer_bus.job.index;
  assign ctx_width = layer_bus.job.width;

  // Issue stream
  assign issue_valid = issue_bus.valid;
  assign issue_group = issue_bus.cmd.group;
  assign issue_slot = issue_bus.cmd.slot;
  assign issue_ox = issue_bus.cmd.ox;
  assign issue_oy = issue_bus.cmd.oy;
  assign issue_chunk = issue_bus.cmd.chunk;
  assign issue_first = issue_bus.cmd.first;
  assign issue_last = issue_bus.cmd.last;
  assign issue_group_last = issue_bus.cmd.group_last;
  assign issue_layer_last = issue_bus.cmd.layer_last;

  // Errors
  assign dma_err_bus.valid = err_valid;
  assign dma_err_bus.client = client_e'(err_client);
  assign dma_err_bus.resp = err_resp;

  // Opcode table with a fixed two-cycle read
  logic [OPC_BITS-1:0] opc_table[OPC_ENTRIES];
  logic [1:0] opc_pending;
  logic [OPC_BITS-1:0] opc_stage;
  logic [OPC_BITS-1:0] opc_data;

  always_ff @(posedge clk) begin
    if (opc_we) begin
      opc_table[opc_waddr] <= opc_wdata;
    end
    opc_stage <= opc_table[opc_bus.addr];
    opc_data  <= opc_stage;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opc_pending <= '0;
    end else begin
      opc_pending <= {opc_pending[0], opc_bus.req};
    end
  end

  assign opc_bus.rvalid = opc_pending[1];
  assign opc_bus.rdata  = opc_data;

  // Scratchpad ready after each layer start
  logic [7:0] spad_count;
  logic spad_ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spad_ready_q <= 1'b1;
      spad_count   <= '0;
    end else if (layer_bus.layer_start) begin
      spad_ready_q <= 1'b0;
      spad_count   <= spad_delay;
    end else if (!spad_ready_q) begin
      if (spad_count == '0) begin
        spad_ready_q <= 1'b1;
      end else begin
        spad_count <= spad_count - 1'b1;
      end
    end
  end

  assign layer_bus.spad_ready = spad_ready_q;
  assign layer_bus.luma_rows = luma_rows;
  assign spad_ready = spad_ready_q;

  // Pixels retire after a delay and return their credits one per cycle
  logic [ 3:0] credit_line  [DELAY_MAX];
  logic [15:0] credits_owed;
  logic [ 7:0] recent;

  always_ff @(posedge clk) begin
    if (!rst_n || layer_bus.flush) begin
      for (int i = 0; i < DELAY_MAX; i++) credit_line[i] <= '0;
      credits_owed <= '0;
    end else begin
      for (int i = 1; i < DELAY_MAX; i++) credit_line[i] <= credit_line[i-1];
      credit_line[0] <= (issue_bus.valid && issue_bus.cmd.first) ?
          ((layer_bus.cfg.mode == MODE_PLANE) ? 4'(SEGS) : 4'd1) : 4'd0;
      credits_owed <= credits_owed + 16'(credit_line[credit_delay[5:0]]) -
          16'(layer_bus.credit_ret);
    end
  end

  assign layer_bus.credit_ret = (credits_owed != '0) && !credit_hold && !layer_bus.flush;

  // Unit idle flags follow the issue stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent <= '0;
    end else if (issue_bus.valid) begin
      recent <= 8'(DRAIN_LAT);
    end else if (recent != '0) begin
      recent <= recent - 1'b1;
    end
  end

  logic line_busy;
  logic thr_owed;

  always_comb begin
    line_busy = 1'b0;
    for (int i = 0; i < DELAY_MAX; i++) begin
      if (credit_line[i] != '0 && i <= int'(credit_delay[5:0])) line_busy = 1'b1;
    end
  end

  assign layer_bus.spad_idle  = (recent == '0);
  assign layer_bus.array_idle = (recent == '0);
  assign layer_bus.post_idle  = (recent == '0) && !line_busy && (credits_owed == '0) && !post_hold &&
      !thr_owed;
  assign layer_bus.cand_count = cand_count;
  assign layer_bus.cand_trunc = cand_trunc;

  // Weight and threshold loads, one at a time each
  logic weight_busy;
  logic [9:0] weight_count;
  logic weight_slot;
  logic thr_busy;
  logic [9:0] thr_count;
  logic thr_slot;

  assign wload_bus.ready = !weight_busy;
  assign tload_bus.ready = !thr_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || layer_bus.flush) begin
      weight_busy <= 1'b0;
      thr_busy <= 1'b0;
      wload_bus.loaded <= '0;
      tload_bus.loaded <= '0;
    end else begin
      wload_bus.loaded <= '0;
      tload_bus.loaded <= '0;
      if (wload_bus.valid && wload_bus.ready) begin
        weight_busy  <= 1'b1;
        weight_count <= load_delay;
        weight_slot  <= wload_bus.slot;
      end else if (weight_busy) begin
        if (weight_count == '0) begin
          weight_busy <= 1'b0;
          wload_bus.loaded[weight_slot] <= 1'b1;
        end else begin
          weight_count <= weight_count - 1'b1;
        end
      end
      if (tload_bus.valid && tload_bus.ready) begin
        thr_busy  <= 1'b1;
        thr_count <= thr_delay;
        thr_slot  <= tload_bus.slot;
      end else if (thr_busy) begin
        if (thr_count == '0) begin
          thr_busy <= 1'b0;
          tload_bus.loaded[thr_slot] <= 1'b1;
        end else begin
          thr_count <= thr_count - 1'b1;
        end
      end
    end
  end

  assign layer_bus.wbuf_idle = !weight_busy;
  assign layer_bus.dma_idle  = !weight_busy;

  // Releases trail the group's last vector, the threshold release by a further lag
  logic [RELEASE_DEPTH:0] release_line;
  logic [RELEASE_DEPTH:0] release_slot;
  int unsigned thr_tap;

  always_ff @(posedge clk) begin
    if (!rst_n || layer_bus.flush) begin
      release_line <= '0;
    end else begin
      release_line <= {release_line[RELEASE_DEPTH-1:0], issue_bus.valid && issue_bus.cmd.group_last};
    end
    release_slot <= {release_slot[RELEASE_DEPTH-1:0], issue_bus.cmd.slot};
  end

  assign thr_tap = POST_RELEASE + int'(thr_release_lag);

  always_comb begin
    wload_bus.released = '0;
    tload_bus.released = '0;
    if (release_line[WBUF_RELEASE]) wload_bus.released[release_slot[WBUF_RELEASE]] = 1'b1;
    if (release_line[thr_tap]) tload_bus.released[release_slot[thr_tap]] = 1'b1;
  end

  // Post stays busy until it has released the thresholds of its last group
  always_comb begin
    thr_owed = 1'b0;
    for (int i = 0; i <= RELEASE_DEPTH; i++) begin
      if (release_line[i] && i < int'(thr_tap)) thr_owed = 1'b1;
    end
  end

  assign wload_valid = wload_bus.valid;
  assign wload_ready = wload_bus.ready;
  assign wload_slot = wload_bus.slot;
  assign wload_addr = wload_bus.addr;
  assign wload_rows = wload_bus.rows;
  assign tload_valid = tload_bus.valid;
  assign tload_ready = tload_bus.ready;
  assign tload_slot = tload_bus.slot;
  assign tload_thr = tload_bus.thr;
  assign wload_loaded = wload_bus.loaded;
  assign tload_loaded = tload_bus.loaded;
  assign wload_released = wload_bus.released;
  assign tload_released = tload_bus.released;
  assign idle_all = layer_bus.post_idle && !weight_busy && !thr_busy;
endmodule
