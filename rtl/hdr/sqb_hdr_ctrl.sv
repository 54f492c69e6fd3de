// HDR frame control

module sqb_hdr_ctrl
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_hdr_queue_if.ctrl queue,
    sqb_hdr_ctl_if.ctrl ctl,
    sqb_hdr_cfg_if.ctrl cfg,
    sqb_hdr_px_if.ctrl px_e0,
    sqb_hdr_px_if.ctrl px_e1,
    sqb_hdr_px_if.ctrl px_e2,
    sqb_hdr_px_if.ctrl px_ref,
    sqb_hdr_slot_if.ctrl slot,
    sqb_hdr_rd_if.ctrl rd,
    sqb_hdr_wr_if.ctrl wr
);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_TEARDOWN
  } state_e;

  localparam int unsigned DRAIN_W = $clog2(PIPE_DRAIN + 1);

  // Stream lanes of the slot samples
  localparam int unsigned LANE_E0 = 0;
  localparam int unsigned LANE_E1 = 1;
  localparam int unsigned LANE_E2 = 2;
  localparam int unsigned LANE_REF = 3;

  state_e state;
  logic take;
  logic busy;

  // Issue position and flags of the next slot
  logic [X_W-1:0] column;
  logic [Y_W-1:0] row;
  logic [X_W-1:0] column_next;
  logic [Y_W-1:0] row_next;
  logic flush_column;
  logic flush_row;
  logic last_column;
  logic last_row;
  logic slot_flush;
  logic issuing;
  logic issue;
  logic [DRAIN_W-1:0] since_issue;

  // Streams
  logic [READ_STREAMS-1:0] used;
  logic [READ_STREAMS-1:0] px_valid;
  logic [READ_STREAMS-1:0][PIX_W-1:0] px_data;
  logic [READ_STREAMS-1:0] px_take;
  logic px_ready;

  // Output credits
  logic [CREDIT_W-1:0] credits;
  logic needs_credit;
  logic credit_free;
  logic credit_take;

  // Frame ends and teardown
  logic error_in;
  stream_e error_stream_in;
  logic [1:0] error_resp_in;
  logic error_valid;
  stream_e error_stream;
  logic [1:0] error_resp;
  logic abort_pending;
  logic error_seen;
  logic abort_seen;
  logic complete;
  logic stop_frame;
  logic drained;
  logic teardown_end;
  logic idle_abort;

  // Stream heads
  assign px_valid = {px_ref.valid, px_e2.valid, px_e1.valid, px_e0.valid};
  assign px_data = {px_ref.data, px_e2.data, px_e1.data, px_e0.data};
  assign px_e0.take = px_take[LANE_E0];
  assign px_e1.take = px_take[LANE_E1];
  assign px_e2.take = px_take[LANE_E2];
  assign px_ref.take = px_take[LANE_REF];

  // Take the queue head
  assign busy = state != STATE_IDLE;
  assign take = !busy && queue.valid && ctl.enable && !ctl.halted && !ctl.aborting && !ctl.abort &&
      rd.idle && wr.idle;
  assign queue.ready = take;

  // Issue one slot when its pixels and its credit are there
  assign slot_flush = flush_column || flush_row;
  // A slot starts an output beat at x mod 8 = 2 from row 2 on, which is (x - 2) mod 8 = 0 for x >= 2
  assign needs_credit = (column[2:0] == 3'd2) && (row[Y_W-1:1] != '0);
  assign credit_free = credits != '0;
  assign px_ready = &(px_valid | ~used);
  assign issue = issuing && (slot_flush || px_ready) && (!needs_credit || credit_free);
  assign credit_take = issue && needs_credit;
  assign px_take = used & {READ_STREAMS{issue && !slot_flush}};

  // Step the raster, two flush columns a row and two flush rows a frame. Width and height are
  // even, so the second flush column and row are the odd ones.
  assign last_column = flush_column && column[0];
  assign last_row = flush_row && row[0];
  assign column_next = column + X_W'(1'b1);
  assign row_next = row + Y_W'(1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column <= '0;
      row <= '0;
      flush_column <= 1'b0;
      flush_row <= 1'b0;
    end else if (take) begin
      column <= '0;
      row <= '0;
      flush_column <= 1'b0;
      flush_row <= 1'b0;
    end else if (issue) begin
      if (last_column) begin
        column <= '0;
        flush_column <= 1'b0;
        row <= row_next;
        flush_row <= flush_row || (row_next == cfg.frame.height[Y_W-1:0]);
      end else begin
        column <= column_next;
        flush_column <= flush_column || (column_next == cfg.frame.width[X_W-1:0]);
      end
    end
  end

  // Allow issue until the last slot or a stop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
    end else if (take) begin
      issuing <= 1'b1;
    end else if (stop_frame || complete || (issue && last_column && last_row)) begin
      issuing <= 1'b0;
    end
  end

  // Count cycles since the last slot, saturating at the pipeline drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_issue <= DRAIN_W'(PIPE_DRAIN);
    end else if (issue) begin
      since_issue <= DRAIN_W'(1'b1);
    end else if (since_issue != DRAIN_W'(PIPE_DRAIN)) begin
      since_issue <= since_issue + DRAIN_W'(1'b1);
    end
  end

  // Track free output beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
    end else if (take) begin
      credits <= CREDIT_W'(OUT_BEATS);
    end else begin
      credits <= credits + CREDIT_W'(wr.credit) - CREDIT_W'(credit_take);
    end
  end

  // Register the slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.valid <= 1'b0;
    end else begin
      slot.valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot.pos.x <= column;
      slot.pos.y <= row;
      slot.pos.flush <= slot_flush;
      for (int unsigned stream = 0; stream < READ_STREAMS; stream++) begin
        slot.sample[stream] <= px_take[stream] ? px_data[stream] : '0;
      end
    end
  end

  // Pick the first error, the lower stream number on a tie
  assign error_in = busy && (rd.error || wr.error);
  assign error_stream_in = rd.error ? rd.error_stream : wr.error_stream;
  assign error_resp_in = rd.error ? rd.error_resp : wr.error_resp;

  // Decide how the frame ends
  assign complete = (state == STATE_RUN) && wr.done && !error_in;
  assign stop_frame = (state == STATE_RUN) && !complete && (error_in || ctl.abort);
  assign drained = rd.idle && wr.idle && (since_issue == DRAIN_W'(PIPE_DRAIN));
  assign teardown_end = (state == STATE_TEARDOWN) && drained;
  assign error_seen = error_valid || error_in;
  assign abort_seen = abort_pending || ctl.abort;
  assign idle_abort = ctl.abort && (!busy || complete);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (take) begin
            state <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          // Take both ends in one branch. Chained branches that never meet leave an x in the
          // equivalence reference for the case of neither.
          if (complete || stop_frame) begin
            state <= complete ? STATE_IDLE : STATE_TEARDOWN;
          end
        end
        STATE_TEARDOWN: begin
          if (drained) begin
            state <= STATE_IDLE;
          end
        end
        default: state <= STATE_IDLE;
      endcase
    end
  end

  // Capture the first error and any abort of the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_valid   <= 1'b0;
      abort_pending <= 1'b0;
    end else if (take) begin
      error_valid   <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      if (error_in) begin
        error_valid <= 1'b1;
      end
      if (busy && !complete && ctl.abort) begin
        abort_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_stream <= STREAM_E0;
      error_resp   <= RESP_OKAY;
    end else if (error_in && !error_valid) begin
      error_stream <= error_stream_in;
      error_resp   <= error_resp_in;
    end
  end

  // Frame start pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.start <= 1'b0;
      rd.start  <= 1'b0;
      wr.start  <= 1'b0;
    end else begin
      cfg.start <= take;
      rd.start  <= take;
      wr.start  <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.frame <= '0;
    end else if (take) begin
      cfg.frame <= queue.frame;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
    end else if (take) begin
      used[LANE_E0]  <= 1'b1;
      used[LANE_E1]  <= queue.frame.exposures[1];
      used[LANE_E2]  <= &queue.frame.exposures;
      used[LANE_REF] <= queue.frame.ref_enable;
    end
  end

  // Frame end pulses and the halt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.done <= 1'b0;
      ctl.error <= 1'b0;
      ctl.abort_done <= 1'b0;
    end else begin
      ctl.done <= complete;
      ctl.error <= teardown_end && error_seen;
      ctl.abort_done <= (teardown_end && abort_seen) || idle_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.halted <= 1'b0;
    end else if (teardown_end || (!busy && (ctl.abort || ctl.resume))) begin
      ctl.halted <= teardown_end && error_seen && !abort_seen;
    end
  end

  // Hold aborting from the request through the abort-done pulse, so that no frame is taken in the
  // cycle in which the host port empties the queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.aborting <= 1'b0;
    end else begin
      ctl.aborting <= (ctl.aborting && !ctl.abort_done) || ctl.abort;
    end
  end

  // Stop both DMA sides during teardown
  assign rd.stop = state == STATE_TEARDOWN;
  assign wr.stop = state == STATE_TEARDOWN;

  // Frame state to the host port and the units
  assign cfg.active = busy;
  assign ctl.busy = busy;
  assign ctl.run_valid = busy;
  assign ctl.run_bank = cfg.frame.bank;
  assign ctl.done_id = cfg.frame.frame_id;
  assign ctl.error_id = cfg.frame.frame_id;
  assign ctl.error_stream = error_stream;
  assign ctl.error_resp = error_resp;

  // Count frame cycles and the waits of the next slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.perf_cycles <= '0;
      ctl.perf_wait_stream <= '0;
      ctl.perf_wait_out <= '0;
    end else if (take || busy) begin
      ctl.perf_cycles <= take ? '0 : ctl.perf_cycles + COUNT_W'(1'b1);
      for (int unsigned stream = 0; stream < READ_STREAMS; stream++) begin
        if (take || (issuing && !slot_flush && used[stream] && !px_valid[stream])) begin
          ctl.perf_wait_stream[stream] <= take ? '0 : ctl.perf_wait_stream[stream] + COUNT_W'(1'b1);
        end
      end
      if (take || (issuing && needs_credit && !credit_free)) begin
        ctl.perf_wait_out <= take ? '0 : ctl.perf_wait_out + COUNT_W'(1'b1);
      end
    end
  end
endmodule
