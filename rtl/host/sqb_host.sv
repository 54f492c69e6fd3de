// Host port

module sqb_host
  import sqb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic soft_reset,

    // Register port
    // verilator lint_off UNUSEDSIGNAL
    // Protection is not checked, and strobes and the byte offset are ignored because every
    // register access is a full word.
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
    // verilator lint_on UNUSEDSIGNAL
    output logic irq,

    // Unit ports
    sqb_job_if.host job,
    sqb_ctrl_if.host ctrl,
    sqb_tbl_rd_if.table_side opc_rd,
    sqb_tbl_rd_if.table_side thr_rd,
    sqb_dbg_if.host dbg,
    sqb_dma_rd_if.client desc_rd,
    sqb_dma_rd_if.client slot_rd,
    sqb_dma_wr_if.client evt_wr
);
  localparam int unsigned SOFT_RESET_CYCLES = 4;

  typedef enum logic [1:0] {
    SR_IDLE,
    SR_QUIESCE,
    SR_DRAIN,
    SR_PULSE
  } soft_state_e;

  soft_state_e soft_state;
  logic [1:0] soft_count;
  logic host_rst_n;
  logic soft_reset_req;
  logic axil_idle;

  logic enable;
  logic evq_restart;
  logic [31:0] job_base;
  logic [8:0] job_size;
  logic [7:0] job_prod;
  logic [7:0] job_cons;
  logic [7:0] job_fetch;
  logic [31:0] evq_base;
  logic [12:0] evq_size;
  logic [11:0] evq_prod;
  logic [15:0] retry_cycles;
  logic [15:0] frame_thresh;
  logic frame_thresh_write;
  logic [15:0] frame_count;
  logic [31:0] coal_timeout;
  logic evq_stopped;
  logic evq_overflow;
  logic evq_drained;
  logic int_frame;
  logic int_error;
  logic int_overflow;
  logic int_fault;
  logic fault_valid;
  logic [7:0] fault_index;
  logic [2:0] fault_client;
  logic [1:0] fault_resp;
  logic handover;

  logic [31:0] perf_total;
  logic [31:0] perf_issue;
  logic [STALL_CAUSES-1:0][31:0] perf_stall;
  logic [31:0] perf_max_gap;
  logic [31:0] perf_layers;
  logic layer_read_start;
  logic [5:0] layer_read_index;
  logic layer_read_done;
  logic [31:0] layer_read_data;

  logic table_start;
  logic table_write;
  logic table_select_thr;
  logic [THR_AW-1:0] table_entry;
  logic [1:0] table_word;
  logic [WORD_BITS-1:0] table_wdata;
  logic table_done;
  logic [WORD_BITS-1:0] table_rdata;

  // Sequence the soft reset on the raw reset, because the pulse clears everything else
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_state <= SR_IDLE;
      soft_count <= '0;
      soft_reset <= 1'b0;
    end else begin
      case (soft_state)
        SR_IDLE: begin
          if (soft_reset_req) begin
            soft_state <= SR_QUIESCE;
          end
        end
        SR_QUIESCE: begin
          if (!ctrl.busy && ctrl.axi_idle) begin
            soft_state <= SR_DRAIN;
          end
        end
        SR_DRAIN: begin
          if (axil_idle) begin
            soft_state <= SR_PULSE;
            soft_count <= '0;
            soft_reset <= 1'b1;
          end
        end
        SR_PULSE: begin
          soft_count <= soft_count + 2'd1;
          if (soft_count == 2'(SOFT_RESET_CYCLES - 1)) begin
            soft_state <= SR_IDLE;
            soft_reset <= 1'b0;
          end
        end
        default: soft_state <= SR_IDLE;
      endcase
    end
  end

  assign host_rst_n = rst_n && !soft_reset;
  assign ctrl.quiesce = (soft_state != SR_IDLE);
  assign ctrl.enable = enable;

  assign handover = job.evt_valid && job.evt_ready;

  // Registers
  sqb_host_regs u_regs (
      .clk               (clk),
      .rst_n             (host_rst_n),
      .block             (soft_state == SR_DRAIN),
      .axil_idle         (axil_idle),
      .s_axil_awaddr     (s_axil_awaddr[AXIL_AW-1:2]),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr[AXIL_AW-1:2]),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .irq               (irq),
      .enable            (enable),
      .abort             (ctrl.abort),
      .evq_restart       (evq_restart),
      .soft_reset_req    (soft_reset_req),
      .wt_base           (ctrl.wt_base),
      .cand_thresh       (ctrl.cand_thresh),
      .job_base          (job_base),
      .job_size          (job_size),
      .job_prod          (job_prod),
      .evq_base          (evq_base),
      .evq_size          (evq_size),
      .retry_cycles      (retry_cycles),
      .frame_thresh      (frame_thresh),
      .frame_thresh_write(frame_thresh_write),
      .coal_timeout      (coal_timeout),
      .busy              (ctrl.busy),
      .job_start         (job.job_valid && job.job_ready),
      .halted            (ctrl.halted),
      .frame_open        (ctrl.frame_open),
      .soft_reset_pending(ctrl.quiesce),
      .evq_stopped       (evq_stopped),
      .evq_overflow      (evq_overflow),
      .evq_drained       (evq_drained),
      .job_cons          (job_cons),
      .job_fetch         (job_fetch),
      .evq_prod          (evq_prod),
      .frame_count       (frame_count),
      .int_frame         (int_frame),
      .int_error         (int_error),
      .int_overflow      (int_overflow),
      .int_fault         (int_fault),
      .fault_valid       (fault_valid),
      .fault_index       (fault_index),
      .fault_client      (fault_client),
      .fault_resp        (fault_resp),
      .perf_total        (perf_total),
      .perf_issue        (perf_issue),
      .perf_stall        (perf_stall),
      .perf_max_gap      (perf_max_gap),
      .perf_layers       (perf_layers),
      .layer_read_start  (layer_read_start),
      .layer_read_index  (layer_read_index),
      .layer_read_done   (layer_read_done),
      .layer_read_data   (layer_read_data),
      .table_start       (table_start),
      .table_write       (table_write),
      .table_select_thr  (table_select_thr),
      .table_entry       (table_entry),
      .table_word        (table_word),
      .table_wdata       (table_wdata),
      .table_done        (table_done),
      .table_rdata       (table_rdata),
      .dbg_req           (dbg.req),
      .dbg_write         (dbg.write),
      .dbg_addr          (dbg.addr),
      .dbg_wdata         (dbg.wdata),
      .dbg_rvalid        (dbg.rvalid),
      .dbg_rdata         (dbg.rdata)
  );

  // Performance counters
  sqb_host_perf u_perf (
      .clk              (clk),
      .rst_n            (host_rst_n),
      .perf_start       (ctrl.perf_start),
      .perf_run         (ctrl.perf_run),
      .perf_issue       (ctrl.perf_issue),
      .perf_stall       (ctrl.perf_stall),
      .perf_layer_end   (ctrl.perf_layer_end),
      .perf_layer_index (ctrl.perf_layer_index),
      .perf_layer_cycles(ctrl.perf_layer_cycles),
      .perf_gap_valid   (ctrl.perf_gap_valid),
      .perf_gap         (ctrl.perf_gap),
      .total_cycles     (perf_total),
      .issue_cycles     (perf_issue),
      .stall_cycles     (perf_stall),
      .max_gap          (perf_max_gap),
      .layer_count      (perf_layers),
      .layer_read_start (layer_read_start),
      .layer_read_index (layer_read_index),
      .layer_read_done  (layer_read_done),
      .layer_read_data  (layer_read_data)
  );

  // Opcode and threshold tables
  sqb_host_tables u_tables (
      .clk            (clk),
      .rst_n          (host_rst_n),
      .opc_req        (opc_rd.req),
      .opc_addr       (opc_rd.addr),
      .opc_rvalid     (opc_rd.rvalid),
      .opc_rdata      (opc_rd.rdata),
      .thr_req        (thr_rd.req),
      .thr_addr       (thr_rd.addr),
      .thr_rvalid     (thr_rd.rvalid),
      .thr_rdata      (thr_rd.rdata),
      .host_start     (table_start),
      .host_write     (table_write),
      .host_select_thr(table_select_thr),
      .host_entry     (table_entry),
      .host_word      (table_word),
      .host_wdata     (table_wdata),
      .host_done      (table_done),
      .host_rdata     (table_rdata)
  );

  // Job ring fetch
  sqb_job_fetch u_job_fetch (
      .clk           (clk),
      .rst_n         (host_rst_n),
      .enable        (enable),
      .quiesce       (ctrl.quiesce),
      .job_base      (job_base),
      .job_size      (job_size),
      .job_prod      (job_prod),
      .job_cons      (job_cons),
      .job_fetch     (job_fetch),
      .desc_req_valid(desc_rd.req_valid),
      .desc_req_ready(desc_rd.req_ready),
      .desc_req_addr (desc_rd.req_addr),
      .desc_req_beats(desc_rd.req_beats),
      .desc_rsp_valid(desc_rd.rsp_valid),
      .desc_rsp_data (desc_rd.rsp_data),
      .desc_done     (desc_rd.done),
      .desc_done_err (desc_rd.done_err),
      .desc_done_resp(desc_rd.done_resp),
      .job_valid     (job.job_valid),
      .job_ready     (job.job_ready),
      .job           (job.job),
      .handover      (handover)
  );

  // Event queue writer
  sqb_event_writer u_event_writer (
      .clk               (clk),
      .rst_n             (host_rst_n),
      .quiesce           (ctrl.quiesce),
      .evq_base          (evq_base),
      .evq_size          (evq_size),
      .retry_cycles      (retry_cycles),
      .frame_thresh      (frame_thresh),
      .frame_thresh_write(frame_thresh_write),
      .coal_timeout      (coal_timeout),
      .restart           (evq_restart),
      .evq_prod          (evq_prod),
      .stopped           (evq_stopped),
      .drained           (evq_drained),
      .overflow          (evq_overflow),
      .frame_count       (frame_count),
      .int_frame         (int_frame),
      .int_error         (int_error),
      .int_overflow      (int_overflow),
      .int_fault         (int_fault),
      .fault_valid       (fault_valid),
      .fault_index       (fault_index),
      .fault_client      (fault_client),
      .fault_resp        (fault_resp),
      .evt_valid         (job.evt_valid),
      .evt_ready         (job.evt_ready),
      .evt_data          (job.evt_data),
      .evt_space         (job.evt_space),
      .slot_req_valid    (slot_rd.req_valid),
      .slot_req_ready    (slot_rd.req_ready),
      .slot_req_addr     (slot_rd.req_addr),
      .slot_req_beats    (slot_rd.req_beats),
      .slot_rsp_valid    (slot_rd.rsp_valid),
      .slot_rsp_data     (slot_rd.rsp_data),
      .slot_done         (slot_rd.done),
      .slot_done_err     (slot_rd.done_err),
      .slot_done_resp    (slot_rd.done_resp),
      .write_req_valid   (evt_wr.req_valid),
      .write_req_ready   (evt_wr.req_ready),
      .write_req_addr    (evt_wr.req_addr),
      .write_req_beats   (evt_wr.req_beats),
      .write_req_data    (evt_wr.req_data),
      .write_req_strb    (evt_wr.req_strb),
      .write_done        (evt_wr.done),
      .write_done_resp   (evt_wr.done_resp)
  );
endmodule
