// Sequencer cover points

module sqb_seq_cov
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic job_ready,
    input logic job_frame_start,
    input logic evt_valid,
    input logic evt_ready,
    input logic [29:0] evt_data,
    input logic layer_start,
    input layer_t cfg,
    input logic frame_open,
    input logic abort,
    input logic quiesce,
    input logic busy,
    input logic halted,
    input logic [STALL_CAUSES-1:0] perf_stall,
    input logic issue_valid,
    input logic dma_err_valid,
    input client_e dma_err_client,
    input logic [1:0] dma_err_resp
);
  logic started;
  logic abort_q;
  logic quiesce_q;
  logic abort_edge;
  logic quiesce_edge;
  logic accept;
  logic handover;
  logic in_job;
  logic error_seen;
  logic abort_seen;
  logic abort_after_error;
  logic abort_twice;
  logic issued_in_layer;
  logic weight_error_halt;
  logic weight_error_cleared;
  logic [7:0] layers_in_job;
  evt_type_e evt_type;
  err_src_e evt_source;
  desc_fault_e evt_fault;
  reject_e evt_reason;

  // Decode the handed-over event
  assign evt_type = evt_type_e'(evt_data[29:28]);
  assign evt_source = err_src_e'(evt_data[3:0]);
  assign evt_fault = desc_fault_e'(evt_data[11:8]);
  assign evt_reason = reject_e'(evt_data[12:8]);
  assign accept = job_valid && job_ready;
  assign handover = evt_valid && evt_ready;
  assign abort_edge = abort && !abort_q;
  assign quiesce_edge = quiesce && !quiesce_q;

  // Sample the layer context one cycle after its start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      abort_q <= 1'b0;
      quiesce_q <= 1'b0;
    end else begin
      started <= layer_start;
      abort_q <= abort;
      quiesce_q <= quiesce;
    end
  end

  // Track what has happened to the running job. A job that fails its descriptor check hands
  // over its event in the cycle after it is accepted, so an abort in the cycle of acceptance
  // counts as one written during the job.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job <= 1'b0;
      error_seen <= 1'b0;
      abort_seen <= 1'b0;
      abort_after_error <= 1'b0;
      abort_twice <= 1'b0;
      layers_in_job <= '0;
    end else if (accept) begin
      in_job <= 1'b1;
      error_seen <= 1'b0;
      abort_seen <= abort_edge;
      abort_after_error <= 1'b0;
      abort_twice <= 1'b0;
      layers_in_job <= '0;
    end else begin
      if (handover) begin
        in_job <= 1'b0;
      end
      if (in_job && dma_err_valid) begin
        error_seen <= 1'b1;
      end
      if (in_job && abort_edge && !handover) begin
        abort_seen <= 1'b1;
        abort_twice <= abort_seen;
        abort_after_error <= abort_after_error || error_seen;
      end
      if (layer_start && layers_in_job != '1) begin
        layers_in_job <= layers_in_job + 1'b1;
      end
    end
  end

  // Follow a weight error through halt, abort and the next job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_in_layer <= 1'b0;
      weight_error_halt <= 1'b0;
      weight_error_cleared <= 1'b0;
    end else begin
      if (layer_start) begin
        issued_in_layer <= 1'b0;
      end else if (issue_valid) begin
        issued_in_layer <= 1'b1;
      end
      if (dma_err_valid && dma_err_client == CL_WEIGHT && dma_err_resp == RESP_SLVERR &&
          issued_in_layer) begin
        weight_error_halt <= 1'b1;
        weight_error_cleared <= 1'b0;
      end else if (weight_error_halt && halted && abort_edge && !in_job) begin
        weight_error_halt <= 1'b0;
        weight_error_cleared <= 1'b1;
      end else if (accept) begin
        weight_error_cleared <= 1'b0;
      end
    end
  end

  // Supported layer shapes
  c_shape_plane_k3_s1_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd3 && cfg.s == 2'd1 && !cfg.pool);
  c_shape_plane_k3_s1_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd3 && cfg.s == 2'd1 && cfg.pool);
  c_shape_plane_k3_s2_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd3 && cfg.s == 2'd2 && !cfg.pool);
  c_shape_plane_k3_s2_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd3 && cfg.s == 2'd2 && cfg.pool);
  c_shape_plane_k5_s1_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd5 && cfg.s == 2'd1 && !cfg.pool);
  c_shape_plane_k5_s1_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd5 && cfg.s == 2'd1 && cfg.pool);
  c_shape_plane_k5_s2_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd5 && cfg.s == 2'd2 && !cfg.pool);
  c_shape_plane_k5_s2_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.k == 3'd5 && cfg.s == 2'd2 && cfg.pool);
  c_shape_bin_k1_s1_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd1 && cfg.s == 2'd1 && !cfg.pool);
  c_shape_bin_k1_s1_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd1 && cfg.s == 2'd1 && cfg.pool);
  c_shape_bin_k1_s2_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd1 && cfg.s == 2'd2 && !cfg.pool);
  c_shape_bin_k1_s2_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd1 && cfg.s == 2'd2 && cfg.pool);
  c_shape_bin_k3_s1_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd3 && cfg.s == 2'd1 && !cfg.pool);
  c_shape_bin_k3_s1_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd3 && cfg.s == 2'd1 && cfg.pool);
  c_shape_bin_k3_s2_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd3 && cfg.s == 2'd2 && !cfg.pool);
  c_shape_bin_k3_s2_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd3 && cfg.s == 2'd2 && cfg.pool);
  c_shape_bin_k5_s1_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd5 && cfg.s == 2'd1 && !cfg.pool);
  c_shape_bin_k5_s1_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd5 && cfg.s == 2'd1 && cfg.pool);
  c_shape_bin_k5_s2_pool0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd5 && cfg.s == 2'd2 && !cfg.pool);
  c_shape_bin_k5_s2_pool2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_BIN && cfg.k == 3'd5 && cfg.s == 2'd2 && cfg.pool);
  c_shape_score_k1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_SCORE && cfg.k == 3'd1 && cfg.s == 2'd1 && !cfg.pool);
  c_shape_score_k3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_SCORE && cfg.k == 3'd3 && cfg.s == 2'd1 && !cfg.pool);

  // Layer geometry corners
  c_s2_odd_width_plane :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode == MODE_PLANE && cfg.s == 2'd2 && cfg.in_w[0]);
  c_pool_odd_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.pool && (cfg.conv_w[0] || cfg.conv_h[0]));
  c_layer_chain :
  cover property (@(posedge clk) disable iff (!rst_n) started && layers_in_job >= 8'd2);
  c_bin_width_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode != MODE_PLANE && cfg.in_w == DIM_W'(MAX_WIDTH));
  c_bin_height_max :
  cover property (@(posedge clk) disable iff (!rst_n)
      started && cfg.mode != MODE_PLANE && cfg.in_h == DIM_W'(MAX_HEIGHT));

  // Event types
  c_evt_done :
  cover property (@(posedge clk) disable iff (!rst_n) handover && evt_type == EVT_DONE);
  c_evt_job_error :
  cover property (@(posedge clk) disable iff (!rst_n) handover && evt_type == EVT_JOB_ERROR);
  c_evt_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) handover && evt_type == EVT_ABORTED);
  c_evt_rejected :
  cover property (@(posedge clk) disable iff (!rst_n) handover && evt_type == EVT_REJECTED);
  c_evt_done_trunc :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_DONE && evt_data[11] && evt_data[10:0] == 11'(CAND_CAP));

  // Job error sources
  c_error_desc_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_DESC_READ);
  c_error_luma_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_LUMA_READ);
  c_error_weight_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_WEIGHT_READ);
  c_error_cand_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_CAND_WRITE);
  c_error_desc_check :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_DESC_CHECK);
  c_error_frame_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_FRAME_CLOSED);

  // Descriptor faults
  c_fault_width :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_DESC_CHECK &&
      evt_fault == DESC_WIDTH);
  c_fault_height :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_DESC_CHECK &&
      evt_fault == DESC_HEIGHT);
  c_fault_table_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_DESC_CHECK &&
      evt_fault == DESC_TABLE_START);
  c_fault_cand_align :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && evt_source == SRC_DESC_CHECK &&
      evt_fault == DESC_CAND_ALIGN);

  // Layer reject reasons
  c_reject_opcode :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_OPCODE);
  c_reject_kernel :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_KERNEL);
  c_reject_stride :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_STRIDE);
  c_reject_pool :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_POOL);
  c_reject_cin :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_CIN);
  c_reject_cout :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_COUT);
  c_reject_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_WINDOW);
  c_reject_wbuf_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_WBUF_ROWS);
  c_reject_plane_not_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_PLANE_NOT_FIRST);
  c_reject_score_not_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_SCORE_NOT_LAST);
  c_reject_src_eq_dst :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_SRC_EQ_DST);
  c_reject_src_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_SRC_CHAIN);
  c_reject_cin_chain :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_CIN_CHAIN);
  c_reject_thr_range :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_THR_RANGE);
  c_reject_no_last :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_NO_LAST);
  c_reject_empty_map :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_EMPTY_MAP);
  c_reject_bank_fit :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && evt_reason == REJ_BANK_FIT);

  // Issue stall causes
  c_stall_weight :
  cover property (@(posedge clk) disable iff (!rst_n) perf_stall[STALL_WEIGHT]);
  c_stall_input :
  cover property (@(posedge clk) disable iff (!rst_n) perf_stall[STALL_INPUT]);
  c_stall_credit :
  cover property (@(posedge clk) disable iff (!rst_n) perf_stall[STALL_CREDIT]);
  c_stall_bank :
  cover property (@(posedge clk) disable iff (!rst_n) perf_stall[STALL_BANK]);

  // Abort in each job state
  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_edge && !in_job && !busy && !halted && !handover);
  c_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) handover && evt_type == EVT_ABORTED);
  c_abort_error_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && abort_after_error);
  c_abort_reject_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_REJECTED && abort_seen);
  c_abort_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_JOB_ERROR && abort_seen &&
      evt_source inside {SRC_DESC_READ, SRC_DESC_CHECK, SRC_FRAME_CLOSED});
  c_abort_abort_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      handover && evt_type == EVT_ABORTED && abort_twice);
  c_abort_at_handover :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && handover);
  c_abort_halted :
  cover property (@(posedge clk) disable iff (!rst_n) abort_edge && halted && !in_job);

  // Soft reset in each job state
  c_soft_reset_idle :
  cover property (@(posedge clk) disable iff (!rst_n) quiesce_edge && !in_job && !halted);
  c_soft_reset_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      quiesce_edge && in_job && !error_seen && !abort_seen);
  c_soft_reset_error_teardown :
  cover property (@(posedge clk) disable iff (!rst_n) quiesce_edge && in_job && error_seen);
  c_soft_reset_abort_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      quiesce_edge && in_job && abort_seen && !error_seen);
  c_soft_reset_halted :
  cover property (@(posedge clk) disable iff (!rst_n) quiesce_edge && halted && !in_job);

  // Weight error mid-layer, abort, next job
  c_weight_slverr_abort_next :
  cover property (@(posedge clk) disable iff (!rst_n) weight_error_cleared && accept);

  // Scale appended to an open frame
  c_frame_append :
  cover property (@(posedge clk) disable iff (!rst_n) accept && !job_frame_start && frame_open);
endmodule
