// Sequencer job and layer control

module sqb_seq_ctrl
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_job_if.seq job,
    sqb_ctrl_if.seq ctrl,
    sqb_tbl_rd_if.client opc_rd,
    sqb_dma_err_if.seq dma_err,

    // Layer broadcast
    output layer_t cfg,
    output job_ctx_t job_ctx,
    output logic job_start,
    output logic layer_start,
    output logic flush,
    output logic cand_restore,
    output logic frame_close,
    input logic spad_idle,
    input logic wbuf_idle,
    input logic array_idle,
    input logic post_idle,
    input logic dma_idle,
    input logic [10:0] cand_count,
    input logic cand_trunc,

    // Entry decode
    output logic decode_start,
    output logic decode_clear,
    output logic [OPC_BITS-1:0] decode_entry,
    output logic [OPC_AW-1:0] decode_index,
    output logic [2:0] decode_reader_k,
    output logic decode_first,
    output logic [31:0] decode_wt_base,
    input logic decode_busy,
    input logic decode_done,
    input layer_t decode_cfg,
    input reject_e decode_reason,

    // Slots
    output logic   context_shift,
    output logic   current_valid,
    output layer_t next_cfg,
    output logic   next_ready,
    output logic   slots_clear,
    output logic   slots_hold,

    // Loop
    output logic loop_stop,
    output logic src_busy,
    input logic issue_valid,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t issue_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [STALL_CAUSES-1:0] loop_stall,

    output logic [1:0] bank_busy
);
  localparam int unsigned DRAIN_WAIT = 2;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_FETCH,
    JOB_NEXT,
    JOB_RUN,
    JOB_DRAIN,
    JOB_TEARDOWN,
    JOB_EVENT
  } job_state_e;

  typedef enum logic [1:0] {
    END_ABORT,
    END_ERROR,
    END_REJECT
  } end_cause_e;

  job_state_e state;
  job_state_e run_next;
  end_cause_e cause;
  logic halted;
  logic halt_on_handover;
  logic [29:0] event_data;
  logic [31:0] wt_base;

  // Teardown cause details
  err_src_e error_source;
  logic [1:0] error_resp;
  logic [5:0] reject_index;
  reject_e reject_reason;

  // Entry buffer and reads
  logic [OPC_BITS-1:0] entry_head;
  logic [OPC_BITS-1:0] entry_follow;
  logic entry_head_valid;
  logic entry_follow_valid;
  logic [OPC_AW-1:0] head_index;
  logic [OPC_AW-1:0] read_index;
  logic [1:0] fetch_count;
  logic [1:0] read_tag_valid;
  logic [1:0] read_tag_head;
  logic read_issue;
  logic read_to_head;

  // Layer contexts
  logic next_valid;
  reject_e next_reason;
  logic decode_first_pending;
  logic want_decode;

  // Drain and teardown
  logic [1:0] wait_count;
  logic drain_idle;
  logic teardown_idle;
  logic job_running;
  logic abort_request;
  logic take_job;
  logic start_layer;
  logic reject_next;
  logic commit;
  logic teardown_done;
  logic event_handover;

  // Performance
  logic [31:0] layer_cycles;
  logic [31:0] gap_cycles;
  logic gap_running;
  logic first_issue_pending;
  logic first_layer;
  logic bank_wait;

  assign abort_request = ctrl.abort || ctrl.quiesce;
  assign job_running = (state == JOB_FETCH) || (state == JOB_NEXT) || (state == JOB_RUN) ||
      (state == JOB_DRAIN);
  assign take_job = job.job_valid && job.job_ready;
  assign event_handover = job.evt_valid && job.evt_ready;
  assign drain_idle = spad_idle && array_idle && post_idle;
  assign teardown_idle = drain_idle && wbuf_idle && dma_idle;
  assign start_layer = (state == JOB_NEXT) && next_valid && (next_reason == REJ_NONE) &&
      drain_idle && !dma_err.valid && !abort_request;
  assign reject_next = (state == JOB_NEXT) && next_valid && (next_reason != REJ_NONE);
  assign commit = (state == JOB_DRAIN) && (wait_count == DRAIN_WAIT[1:0]) && drain_idle &&
      !dma_err.valid && !abort_request;
  assign teardown_done = (state == JOB_TEARDOWN) && (wait_count == DRAIN_WAIT[1:0]) &&
      teardown_idle;

  // Accept a job only with room for its event
  assign job.job_ready = (state == JOB_IDLE) && ctrl.enable && !halted && !ctrl.quiesce &&
      job.evt_space;

  // Step a running job that has no error or abort
  always_comb begin
    run_next = state;
    if (state == JOB_FETCH && fetch_count == 2'd2) begin
      run_next = JOB_NEXT;
    end else if (reject_next) begin
      run_next = JOB_TEARDOWN;
    end else if (start_layer) begin
      run_next = JOB_RUN;
    end else if (state == JOB_RUN && issue_valid && issue_cmd.layer_last) begin
      run_next = JOB_DRAIN;
    end else if (commit) begin
      run_next = cfg.last ? JOB_EVENT : JOB_NEXT;
    end
  end

  // Job state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= JOB_IDLE;
      cause <= END_ABORT;
      halted <= 1'b0;
      halt_on_handover <= 1'b0;
      job_start <= 1'b0;
      frame_close <= 1'b0;
      cand_restore <= 1'b0;
    end else begin
      job_start <= 1'b0;
      frame_close <= 1'b0;
      cand_restore <= 1'b0;

      unique case (state)
        JOB_IDLE: begin
          if (ctrl.abort && halted) begin
            halted <= 1'b0;
          end
          if (take_job) begin
            halt_on_handover <= 1'b0;
            if (job.job.read_err) begin
              event_data <= evt_error(job.job.index, SRC_DESC_READ, job.job.resp, DESC_OK);
              halt_on_handover <= 1'b1;
              frame_close <= 1'b1;
              state <= JOB_EVENT;
            end else if (job.job.fault != DESC_OK) begin
              event_data <= evt_error(job.job.index, SRC_DESC_CHECK, 2'd0, job.job.fault);
              frame_close <= job.job.desc.frame_start;
              state <= JOB_EVENT;
            end else if (!job.job.desc.frame_start && !ctrl.frame_open) begin
              event_data <= evt_error(job.job.index, SRC_FRAME_CLOSED, 2'd0, DESC_OK);
              state <= JOB_EVENT;
            end else begin
              job_start <= 1'b1;
              state <= JOB_FETCH;
            end
          end
        end

        JOB_FETCH, JOB_NEXT, JOB_RUN, JOB_DRAIN: begin
          if (dma_err.valid) begin
            cause <= END_ERROR;
            state <= JOB_TEARDOWN;
          end else if (abort_request) begin
            cause <= END_ABORT;
            state <= JOB_TEARDOWN;
          end else begin
            state <= run_next;
            if (reject_next) begin
              cause <= END_REJECT;
            end
            if (commit && cfg.last) begin
              event_data <= evt_done(job_ctx.index, cand_count, cand_trunc);
            end
          end
        end

        // An AXI error seen here belongs to traffic that the teardown discards, so the cause
        // stays as it was and an abort still ends without a halt
        JOB_TEARDOWN: begin
          if (teardown_done) begin
            cand_restore <= 1'b1;
            halt_on_handover <= (cause == END_ERROR);
            unique case (cause)
              END_ERROR: event_data <= evt_error(job_ctx.index, error_source, error_resp, DESC_OK);
              END_REJECT: event_data <= evt_rejected(job_ctx.index, reject_index, reject_reason);
              default: event_data <= evt_aborted(job_ctx.index);
            endcase
            state <= JOB_EVENT;
          end
        end

        JOB_EVENT: begin
          if (event_handover) begin
            halted <= halt_on_handover;
            state  <= JOB_IDLE;
          end
        end

        // The state is reset and only ever takes a listed value, so this arm is never taken.
        // It still assigns the registers that several arms share, so that synthesis leaves
        // none of them undefined.
        default: begin
          /* verilator coverage_block_off */
          state <= JOB_IDLE;
          cause <= END_ABORT;
          halted <= 1'b0;
          halt_on_handover <= 1'b0;
          event_data <= '0;
        end
      endcase
    end
  end

  assign job.evt_valid = (state == JOB_EVENT);
  assign job.evt_data = event_data;
  assign flush = (state == JOB_TEARDOWN);
  assign loop_stop = (state == JOB_TEARDOWN);
  assign slots_hold = (state == JOB_TEARDOWN);
  assign slots_clear = teardown_done || job_start;
  assign decode_clear = teardown_done;

  // Capture the first AXI error and the rejected entry
  always_ff @(posedge clk) begin
    if (job_running && dma_err.valid) begin
      error_resp <= dma_err.resp;
      unique case (dma_err.client)
        CL_LUMA:   error_source <= SRC_LUMA_READ;
        CL_WEIGHT: error_source <= SRC_WEIGHT_READ;
        CL_CAND:   error_source <= SRC_CAND_WRITE;
        default:   error_source <= SRC_DESC_READ;
      endcase
    end
    if (state == JOB_NEXT && next_valid) begin
      reject_index  <= next_cfg.index;
      reject_reason <= next_reason;
    end
  end

  // Job context
  always_ff @(posedge clk) begin
    if (state == JOB_IDLE && take_job) begin
      job_ctx.index <= job.job.index;
      job_ctx.frame_base <= job.job.desc.frame_base;
      job_ctx.line_stride <= job.job.desc.line_stride;
      job_ctx.width <= job.job.desc.width[DIM_W-1:0];
      job_ctx.height <= job.job.desc.height[DIM_W-1:0];
      job_ctx.scale <= job.job.desc.scale;
      job_ctx.frame_start <= job.job.desc.frame_start;
      job_ctx.cand_base <= job.job.desc.cand_base;
      wt_base <= ctrl.wt_base;
    end
  end

  // Drain and teardown wait
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if ((state == JOB_RUN && issue_valid && issue_cmd.layer_last) ||
                 (job_running && (dma_err.valid || abort_request)) ||
                 reject_next) begin
      wait_count <= '0;
    end else if ((state == JOB_DRAIN || state == JOB_TEARDOWN) &&
                 wait_count != DRAIN_WAIT[1:0]) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  // Read entries two ahead of the decode
  assign want_decode = !decode_busy && !decode_done && !next_valid && entry_head_valid &&
      (entry_follow_valid || entry_head[OPC_LAST_BIT]) &&
      ((state == JOB_NEXT && decode_first_pending) ||
       ((state == JOB_NEXT || state == JOB_RUN || state == JOB_DRAIN) &&
        current_valid && !cfg.last && !decode_first_pending)) &&
      !dma_err.valid && !abort_request;
  assign decode_start = want_decode;
  assign decode_entry = entry_head;
  assign decode_index = head_index;
  assign decode_reader_k = entry_follow[OPC_K_LSB+:3];
  assign decode_first = decode_first_pending;
  assign decode_wt_base = wt_base;

  assign read_issue = (state == JOB_FETCH && fetch_count != 2'd2) || want_decode;
  assign read_to_head = (state == JOB_FETCH && fetch_count == 2'd0);

  always_ff @(posedge clk) begin
    if (!rst_n || state == JOB_IDLE || teardown_done) begin
      fetch_count <= '0;
      read_tag_valid <= '0;
      entry_head_valid <= 1'b0;
      entry_follow_valid <= 1'b0;
    end else begin
      if (state == JOB_FETCH && fetch_count != 2'd2) begin
        fetch_count <= fetch_count + 1'b1;
      end
      read_tag_valid <= {read_tag_valid[0], read_issue};
      read_tag_head  <= {read_tag_head[0], read_to_head};

      if (want_decode) begin
        entry_head_valid   <= entry_follow_valid;
        entry_follow_valid <= 1'b0;
      end
      if (read_tag_valid[1] && opc_rd.rvalid) begin
        if (read_tag_head[1]) entry_head_valid <= 1'b1;
        else entry_follow_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == JOB_IDLE) begin
      read_index <= job.job.desc.table_start[OPC_AW-1:0];
      head_index <= job.job.desc.table_start[OPC_AW-1:0];
    end else begin
      if (read_issue) begin
        read_index <= read_index + 1'b1;
      end
      if (want_decode) begin
        head_index <= head_index + 1'b1;
        entry_head <= entry_follow;
      end
      if (read_tag_valid[1] && opc_rd.rvalid) begin
        if (read_tag_head[1]) entry_head <= opc_rd.rdata;
        else entry_follow <= opc_rd.rdata;
      end
    end
  end

  assign opc_rd.req = read_issue;
  assign opc_rd.addr = read_index;

  // Look-ahead context
  assign context_shift = start_layer;
  assign next_ready = next_valid && (next_reason == REJ_NONE);

  always_ff @(posedge clk) begin
    if (!rst_n || state == JOB_IDLE || teardown_done) begin
      next_valid <= 1'b0;
      current_valid <= 1'b0;
      decode_first_pending <= 1'b1;
      layer_start <= 1'b0;
      bank_busy <= '0;
    end else begin
      layer_start <= start_layer;
      if (want_decode) begin
        decode_first_pending <= 1'b0;
      end
      if (decode_done) begin
        next_valid <= 1'b1;
      end else if (start_layer) begin
        next_valid <= 1'b0;
      end
      if (start_layer) begin
        current_valid <= 1'b1;
        bank_busy[next_cfg.dst] <= 1'b1;
      end
      if (commit) begin
        bank_busy[cfg.dst] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decode_done) begin
      next_cfg <= decode_cfg;
      next_reason <= decode_reason;
    end
    if (start_layer) begin
      cfg <= next_cfg;
    end
  end

  assign src_busy = bank_busy[cfg.src] && (cfg.mode != MODE_PLANE);

  // Status
  assign ctrl.busy = (state != JOB_IDLE);
  assign ctrl.halted = halted;
  assign ctrl.perf_start = take_job;
  assign ctrl.perf_run = (state != JOB_IDLE);
  assign ctrl.perf_issue = issue_valid;
  assign ctrl.perf_stall = loop_stall | (STALL_CAUSES'(bank_wait) << STALL_BANK);

  // Count a decoded next layer that waits for its source bank to drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_wait <= 1'b0;
    end else begin
      bank_wait <= (state == JOB_DRAIN) && next_ready && bank_busy[next_cfg.src] &&
          (next_cfg.mode != MODE_PLANE);
    end
  end

  // Layer cycles and gaps
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl.perf_layer_end <= 1'b0;
      ctrl.perf_gap_valid <= 1'b0;
      gap_running <= 1'b0;
      first_issue_pending <= 1'b0;
      first_layer <= 1'b0;
    end else begin
      ctrl.perf_layer_end <= commit;
      ctrl.perf_gap_valid <= 1'b0;
      if (job_start) begin
        first_layer <= 1'b1;
        gap_running <= 1'b0;
      end
      if (layer_start) begin
        first_issue_pending <= 1'b1;
      end else if (issue_valid && first_issue_pending) begin
        first_issue_pending <= 1'b0;
        first_layer <= 1'b0;
        ctrl.perf_gap_valid <= !first_layer;
      end
      if (issue_valid && issue_cmd.layer_last) begin
        gap_running <= 1'b1;
      end else if (issue_valid) begin
        gap_running <= 1'b0;
      end
      if (state == JOB_TEARDOWN) begin
        gap_running <= 1'b0;
        first_issue_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    layer_cycles <= layer_start ? 32'd1 : layer_cycles + 1'b1;
    if (issue_valid && issue_cmd.layer_last) begin
      gap_cycles <= 32'd1;
    end else if (gap_running) begin
      gap_cycles <= gap_cycles + 1'b1;
    end
    if (commit) begin
      ctrl.perf_layer_index  <= cfg.index;
      ctrl.perf_layer_cycles <= layer_cycles;
    end
    if (issue_valid && first_issue_pending) begin
      ctrl.perf_gap <= gap_cycles;
    end
  end
endmodule
