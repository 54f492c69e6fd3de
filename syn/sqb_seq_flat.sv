// Sequencer with flat ports

module sqb_seq_flat
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs and events
    input  logic        job_valid,
    output logic        job_ready,
    input  job_t        job,
    output logic        evt_valid,
    input  logic        evt_ready,
    output logic [29:0] evt_data,
    input  logic        evt_space,

    // Host control
    input  logic                    ctrl_enable,
    input  logic                    ctrl_abort,
    input  logic                    ctrl_quiesce,
    input  logic [            31:0] ctrl_wt_base,
    input  logic                    ctrl_frame_open,
    output logic                    ctrl_busy,
    output logic                    ctrl_halted,
    output logic                    perf_start,
    output logic                    perf_run,
    output logic                    perf_issue,
    output logic [STALL_CAUSES-1:0] perf_stall,
    output logic                    perf_layer_end,
    output logic [             5:0] perf_layer_index,
    output logic [            31:0] perf_layer_cycles,
    output logic                    perf_gap_valid,
    output logic [            31:0] perf_gap,

    // Opcode table reads
    output logic                opc_req,
    output logic [  OPC_AW-1:0] opc_addr,
    input  logic                opc_rvalid,
    input  logic [OPC_BITS-1:0] opc_rdata,

    // Layer context and unit status
    output layer_t          layer_cfg,
    output job_ctx_t        layer_job,
    output logic            layer_job_start,
    output logic            layer_start,
    output logic            layer_flush,
    output logic            cand_restore,
    output logic            frame_close,
    input  logic            spad_ready,
    input  logic     [15:0] luma_rows,
    input  logic            spad_idle,
    input  logic            wbuf_idle,
    input  logic            array_idle,
    input  logic            post_idle,
    input  logic            dma_idle,
    input  logic     [10:0] cand_count,
    input  logic            cand_trunc,
    input  logic            credit_ret,

    // Issue stream
    output logic   issue_valid,
    output issue_t issue_cmd,

    // Weight group loads
    output logic wload_valid,
    input logic wload_ready,
    output logic wload_slot,
    output logic [31:0] wload_addr,
    output logic [CHUNK_W-1:0] wload_rows,
    output logic [THR_AW-1:0] wload_thr,
    input logic [1:0] wload_loaded,
    input logic [1:0] wload_released,

    // Threshold group loads
    output logic tload_valid,
    input logic tload_ready,
    output logic tload_slot,
    output logic [31:0] tload_addr,
    output logic [CHUNK_W-1:0] tload_rows,
    output logic [THR_AW-1:0] tload_thr,
    input logic [1:0] tload_loaded,
    input logic [1:0] tload_released,

    // Job traffic errors
    input logic          dma_err_valid,
    input client_e       dma_err_client,
    input logic    [1:0] dma_err_resp
);

  sqb_job_if job_bus ();
  sqb_ctrl_if ctrl_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(OPC_AW),
      .DATA_W(OPC_BITS)
  ) opc_bus ();
  sqb_layer_if layer_bus ();
  sqb_issue_if issue_bus ();
  sqb_wload_if wload_bus ();
  sqb_wload_if tload_bus ();
  sqb_dma_err_if dma_err_bus ();

  // Drive the unit inputs
  assign job_bus.job_valid = job_valid;
  assign job_bus.job = job;
  assign job_bus.evt_ready = evt_ready;
  assign job_bus.evt_space = evt_space;
  assign ctrl_bus.enable = ctrl_enable;
  assign ctrl_bus.abort = ctrl_abort;
  assign ctrl_bus.quiesce = ctrl_quiesce;
  assign ctrl_bus.wt_base = ctrl_wt_base;
  assign ctrl_bus.frame_open = ctrl_frame_open;
  assign opc_bus.rvalid = opc_rvalid;
  assign opc_bus.rdata = opc_rdata;
  assign layer_bus.spad_ready = spad_ready;
  assign layer_bus.luma_rows = luma_rows;
  assign layer_bus.spad_idle = spad_idle;
  assign layer_bus.wbuf_idle = wbuf_idle;
  assign layer_bus.array_idle = array_idle;
  assign layer_bus.post_idle = post_idle;
  assign layer_bus.dma_idle = dma_idle;
  assign layer_bus.cand_count = cand_count;
  assign layer_bus.cand_trunc = cand_trunc;
  assign layer_bus.credit_ret = credit_ret;
  assign wload_bus.ready = wload_ready;
  assign wload_bus.loaded = wload_loaded;
  assign wload_bus.released = wload_released;
  assign tload_bus.ready = tload_ready;
  assign tload_bus.loaded = tload_loaded;
  assign tload_bus.released = tload_released;
  assign dma_err_bus.valid = dma_err_valid;
  assign dma_err_bus.client = dma_err_client;
  assign dma_err_bus.resp = dma_err_resp;

  sqb_seq u_seq (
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

  // Return the unit outputs
  assign job_ready = job_bus.job_ready;
  assign evt_valid = job_bus.evt_valid;
  assign evt_data = job_bus.evt_data;
  assign ctrl_busy = ctrl_bus.busy;
  assign ctrl_halted = ctrl_bus.halted;
  assign perf_start = ctrl_bus.perf_start;
  assign perf_run = ctrl_bus.perf_run;
  assign perf_issue = ctrl_bus.perf_issue;
  assign perf_stall = ctrl_bus.perf_stall;
  assign perf_layer_end = ctrl_bus.perf_layer_end;
  assign perf_layer_index = ctrl_bus.perf_layer_index;
  assign perf_layer_cycles = ctrl_bus.perf_layer_cycles;
  assign perf_gap_valid = ctrl_bus.perf_gap_valid;
  assign perf_gap = ctrl_bus.perf_gap;
  assign opc_req = opc_bus.req;
  assign opc_addr = opc_bus.addr;
  assign layer_cfg = layer_bus.cfg;
  assign layer_job = layer_bus.job;
  assign layer_job_start = layer_bus.job_start;
  assign layer_start = layer_bus.layer_start;
  assign layer_flush = layer_bus.flush;
  assign cand_restore = layer_bus.cand_restore;
  assign frame_close = layer_bus.frame_close;
  assign issue_valid = issue_bus.valid;
  assign issue_cmd = issue_bus.cmd;
  assign wload_valid = wload_bus.valid;
  assign wload_slot = wload_bus.slot;
  assign wload_addr = wload_bus.addr;
  assign wload_rows = wload_bus.rows;
  assign wload_thr = wload_bus.thr;
  assign tload_valid = tload_bus.valid;
  assign tload_slot = tload_bus.slot;
  assign tload_addr = tload_bus.addr;
  assign tload_rows = tload_bus.rows;
  assign tload_thr = tload_bus.thr;
endmodule
