// Host port with flat ports

module sqb_host_flat
  import sqb_pkg::*;
#(
    localparam int unsigned WR_BEATS = 4
) (
    input  logic clk,
    input  logic rst_n,
    output logic soft_reset,

    // Register port
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic [AXIL_DW/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AXIL_DW-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic irq,

    // Jobs and events
    output logic        job_valid,
    input  logic        job_ready,
    output job_t        job,
    input  logic        evt_valid,
    output logic        evt_ready,
    input  logic [29:0] evt_data,
    output logic        evt_space,

    // Control and sequencer status
    output logic                           ctrl_enable,
    output logic                           ctrl_abort,
    output logic                           ctrl_quiesce,
    output logic        [            31:0] ctrl_wt_base,
    output logic signed [            15:0] ctrl_cand_thresh,
    input  logic                           ctrl_busy,
    input  logic                           ctrl_halted,
    input  logic                           ctrl_frame_open,
    input  logic                           perf_start,
    input  logic                           perf_run,
    input  logic                           perf_issue,
    input  logic        [STALL_CAUSES-1:0] perf_stall,
    input  logic                           perf_layer_end,
    input  logic        [             5:0] perf_layer_index,
    input  logic        [            31:0] perf_layer_cycles,
    input  logic                           perf_gap_valid,
    input  logic        [            31:0] perf_gap,
    input  logic                           ctrl_axi_idle,

    // Opcode table reads
    input  logic                opc_req,
    input  logic [  OPC_AW-1:0] opc_addr,
    output logic                opc_rvalid,
    output logic [OPC_BITS-1:0] opc_rdata,

    // Threshold table reads
    input  logic                thr_req,
    input  logic [  THR_AW-1:0] thr_addr,
    output logic                thr_rvalid,
    output logic [THR_BITS-1:0] thr_rdata,

    // Scratchpad debug window
    output logic                 dbg_req,
    output logic                 dbg_write,
    output logic [         15:0] dbg_addr,
    output logic [WORD_BITS-1:0] dbg_wdata,
    input  logic                 dbg_rvalid,
    input  logic [WORD_BITS-1:0] dbg_rdata,

    // Descriptor reads
    output logic desc_req_valid,
    input logic desc_req_ready,
    output logic [AXI_AW-1:0] desc_req_addr,
    output logic [REQ_BEATS_W-1:0] desc_req_beats,
    input logic desc_rsp_valid,
    input logic [AXI_DW-1:0] desc_rsp_data,
    input logic desc_done,
    input logic desc_done_err,
    input logic [1:0] desc_done_resp,

    // Slot reads
    output logic slot_req_valid,
    input logic slot_req_ready,
    output logic [AXI_AW-1:0] slot_req_addr,
    output logic [REQ_BEATS_W-1:0] slot_req_beats,
    input logic slot_rsp_valid,
    input logic [AXI_DW-1:0] slot_rsp_data,
    input logic slot_done,
    input logic slot_done_err,
    input logic [1:0] slot_done_resp,

    // Event writes
    output logic evt_wr_req_valid,
    input logic evt_wr_req_ready,
    output logic [AXI_AW-1:0] evt_wr_req_addr,
    output logic [2:0] evt_wr_req_beats,
    output logic [WR_BEATS-1:0][AXI_DW-1:0] evt_wr_req_data,
    output logic [WR_BEATS-1:0][AXI_STRBW-1:0] evt_wr_req_strb,
    input logic evt_wr_done,
    input logic [1:0] evt_wr_done_resp
);

  sqb_job_if job_bus ();
  sqb_ctrl_if ctrl_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(OPC_AW),
      .DATA_W(OPC_BITS)
  ) opc_bus ();
  sqb_tbl_rd_if #(
      .ADDR_W(THR_AW),
      .DATA_W(THR_BITS)
  ) thr_bus ();
  sqb_dbg_if dbg_bus ();
  sqb_dma_rd_if desc_bus ();
  sqb_dma_rd_if slot_bus ();
  sqb_dma_wr_if evt_bus ();

  // Drive the unit inputs
  assign job_bus.job_ready = job_ready;
  assign job_bus.evt_valid = evt_valid;
  assign job_bus.evt_data = evt_data;
  assign ctrl_bus.busy = ctrl_busy;
  assign ctrl_bus.halted = ctrl_halted;
  assign ctrl_bus.frame_open = ctrl_frame_open;
  assign ctrl_bus.perf_start = perf_start;
  assign ctrl_bus.perf_run = perf_run;
  assign ctrl_bus.perf_issue = perf_issue;
  assign ctrl_bus.perf_stall = perf_stall;
  assign ctrl_bus.perf_layer_end = perf_layer_end;
  assign ctrl_bus.perf_layer_index = perf_layer_index;
  assign ctrl_bus.perf_layer_cycles = perf_layer_cycles;
  assign ctrl_bus.perf_gap_valid = perf_gap_valid;
  assign ctrl_bus.perf_gap = perf_gap;
  assign ctrl_bus.axi_idle = ctrl_axi_idle;
  assign opc_bus.req = opc_req;
  assign opc_bus.addr = opc_addr;
  assign thr_bus.req = thr_req;
  assign thr_bus.addr = thr_addr;
  assign dbg_bus.rvalid = dbg_rvalid;
  assign dbg_bus.rdata = dbg_rdata;
  assign desc_bus.req_ready = desc_req_ready;
  assign desc_bus.rsp_valid = desc_rsp_valid;
  assign desc_bus.rsp_data = desc_rsp_data;
  assign desc_bus.done = desc_done;
  assign desc_bus.done_err = desc_done_err;
  assign desc_bus.done_resp = desc_done_resp;
  assign slot_bus.req_ready = slot_req_ready;
  assign slot_bus.rsp_valid = slot_rsp_valid;
  assign slot_bus.rsp_data = slot_rsp_data;
  assign slot_bus.done = slot_done;
  assign slot_bus.done_err = slot_done_err;
  assign slot_bus.done_resp = slot_done_resp;
  assign evt_bus.req_ready = evt_wr_req_ready;
  assign evt_bus.done = evt_wr_done;
  assign evt_bus.done_resp = evt_wr_done_resp;

  sqb_host u_host (
      .clk           (clk),
      .rst_n         (rst_n),
      .soft_reset    (soft_reset),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .job           (job_bus.host),
      .ctrl          (ctrl_bus.host),
      .opc_rd        (opc_bus.table_side),
      .thr_rd        (thr_bus.table_side),
      .dbg           (dbg_bus.host),
      .desc_rd       (desc_bus.client),
      .slot_rd       (slot_bus.client),
      .evt_wr        (evt_bus.client)
  );

  // Return the unit outputs
  assign job_valid = job_bus.job_valid;
  assign job = job_bus.job;
  assign evt_ready = job_bus.evt_ready;
  assign evt_space = job_bus.evt_space;
  assign ctrl_enable = ctrl_bus.enable;
  assign ctrl_abort = ctrl_bus.abort;
  assign ctrl_quiesce = ctrl_bus.quiesce;
  assign ctrl_wt_base = ctrl_bus.wt_base;
  assign ctrl_cand_thresh = ctrl_bus.cand_thresh;
  assign opc_rvalid = opc_bus.rvalid;
  assign opc_rdata = opc_bus.rdata;
  assign thr_rvalid = thr_bus.rvalid;
  assign thr_rdata = thr_bus.rdata;
  assign dbg_req = dbg_bus.req;
  assign dbg_write = dbg_bus.write;
  assign dbg_addr = dbg_bus.addr;
  assign dbg_wdata = dbg_bus.wdata;
  assign desc_req_valid = desc_bus.req_valid;
  assign desc_req_addr = desc_bus.req_addr;
  assign desc_req_beats = desc_bus.req_beats;
  assign slot_req_valid = slot_bus.req_valid;
  assign slot_req_addr = slot_bus.req_addr;
  assign slot_req_beats = slot_bus.req_beats;
  assign evt_wr_req_valid = evt_bus.req_valid;
  assign evt_wr_req_addr = evt_bus.req_addr;
  assign evt_wr_req_beats = evt_bus.req_beats;
  assign evt_wr_req_data = evt_bus.req_data;
  assign evt_wr_req_strb = evt_bus.req_strb;
endmodule
