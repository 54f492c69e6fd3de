// Sequencer proof harness

module sqb_seq_formal
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job fetch and event writer
    input logic job_valid,
    input job_t job_data,
    input logic evt_ready,
    input logic evt_space,

    // Host control
    input logic enable,
    input logic abort,
    input logic quiesce,
    input logic [31:0] wt_base,
    input logic frame_open,

    // Opcode table data
    input logic [OPC_BITS-1:0] opc_rdata,

    // Datapath status
    input logic spad_ready,
    input logic [15:0] luma_rows,
    input logic spad_idle,
    input logic wbuf_idle,
    input logic array_idle,
    input logic post_idle,
    input logic dma_idle,
    input logic [10:0] cand_count,
    input logic cand_trunc,
    input logic credit_ret,

    // Weight and threshold loads
    input logic wload_ready,
    input logic [1:0] wload_loaded,
    input logic [1:0] wload_released,
    input logic tload_ready,
    input logic [1:0] tload_loaded,
    input logic [1:0] tload_released,

    // Job traffic errors
    input logic dma_err_valid,
    input client_e dma_err_client,
    input logic [1:0] dma_err_resp
);
  sqb_job_if job ();
  sqb_ctrl_if ctrl ();
  sqb_tbl_rd_if #(
      .ADDR_W(OPC_AW),
      .DATA_W(OPC_BITS)
  ) opc_rd ();
  sqb_layer_if layer ();
  sqb_issue_if issue ();
  sqb_wload_if wload ();
  sqb_wload_if tload ();
  sqb_dma_err_if dma_err ();

  logic [1:0] read_pipe;
  logic [1:0] weight_pending;
  logic [1:0] thr_pending;
  logic [1:0] weight_owed;
  logic [1:0] thr_owed;
  logic booted = 1'b0;

  // Drive the free inputs
  assign job.job_valid = job_valid;
  assign job.job = job_data;
  assign job.evt_ready = evt_ready;
  assign job.evt_space = evt_space;
  assign ctrl.enable = enable;
  assign ctrl.abort = abort;
  assign ctrl.quiesce = quiesce;
  assign ctrl.wt_base = wt_base;
  assign ctrl.frame_open = frame_open;
  assign ctrl.cand_thresh = '0;
  assign ctrl.axi_idle = 1'b1;
  assign opc_rd.rvalid = read_pipe[1];
  assign opc_rd.rdata = opc_rdata;
  assign layer.spad_ready = spad_ready;
  assign layer.luma_rows = luma_rows;
  assign layer.spad_idle = spad_idle;
  assign layer.wbuf_idle = wbuf_idle;
  assign layer.array_idle = array_idle;
  assign layer.post_idle = post_idle;
  assign layer.dma_idle = dma_idle;
  assign layer.cand_count = cand_count;
  assign layer.cand_trunc = cand_trunc;
  assign layer.credit_ret = credit_ret;
  assign wload.ready = wload_ready;
  assign wload.loaded = wload_loaded;
  assign wload.released = wload_released;
  assign tload.ready = tload_ready;
  assign tload.loaded = tload_loaded;
  assign tload.released = tload_released;
  assign dma_err.valid = dma_err_valid;
  assign dma_err.client = dma_err_client;
  assign dma_err.resp = dma_err_resp;

  sqb_seq u_seq (
      .clk    (clk),
      .rst_n  (rst_n),
      .job    (job),
      .ctrl   (ctrl),
      .opc_rd (opc_rd),
      .layer  (layer),
      .issue  (issue),
      .wload  (wload),
      .tload  (tload),
      .dma_err(dma_err)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end

  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end


  // Return table data exactly two cycles after each read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[0], opc_rd.req};
    end
  end

  // Track loads in flight and releases owed per slot
  for (genvar s = 0; s < 2; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n || layer.flush) begin
        weight_pending[s] <= 1'b0;
        thr_pending[s] <= 1'b0;
        weight_owed[s] <= 1'b0;
        thr_owed[s] <= 1'b0;
      end else begin
        if (wload.valid && wload.ready && wload.slot == 1'(s)) begin
          weight_pending[s] <= 1'b1;
        end else if (wload.loaded[s]) begin
          weight_pending[s] <= 1'b0;
        end
        if (tload.valid && tload.ready && tload.slot == 1'(s)) begin
          thr_pending[s] <= 1'b1;
        end else if (tload.loaded[s]) begin
          thr_pending[s] <= 1'b0;
        end
        if (issue.valid && issue.cmd.group_last && issue.cmd.slot == 1'(s)) begin
          weight_owed[s] <= 1'b1;
          thr_owed[s] <= 1'b1;
        end else begin
          if (wload.released[s]) weight_owed[s] <= 1'b0;
          if (tload.released[s]) thr_owed[s] <= 1'b0;
        end
      end
    end
  end

  // Units signal loads and releases only for work they hold, and a release
  // owed keeps the pipeline behind the issue stage busy
  always_comb begin
    if (rst_n) begin
      a_weight_loaded : assume ((wload.loaded & ~weight_pending) == '0);
      a_thr_loaded : assume ((tload.loaded & ~thr_pending) == '0);
      a_weight_released : assume ((wload.released & ~weight_owed) == '0);
      a_thr_released : assume ((tload.released & ~thr_owed) == '0);
      a_owed_busy : assume ((weight_owed == '0 && thr_owed == '0) ||
                            !(spad_idle && array_idle && post_idle));
    end
  end

  bind sqb_seq sqb_seq_prop u_seq_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (layer.job_start),
      .issue_valid(issue.valid),
      .cfg_mode   (layer.cfg.mode),
      .cfg_src    (layer.cfg.src),
      .bank_busy  (bank_busy),
      .slot_free  (slot_free),
      .loop_active(loop_active),
      .src_busy   (src_busy)
  );
endmodule
