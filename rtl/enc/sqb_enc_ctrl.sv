// Encoder frame control

module sqb_enc_ctrl
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host port
    sqb_enc_queue_if.ctrl queue,
    sqb_enc_ctl_if.ctrl   ctl,

    // Units
    sqb_enc_frame_if.ctrl frame,
    sqb_enc_mb_if.ctrl    mb,
    sqb_enc_fetch_if.ctrl fetch_win,
    sqb_enc_fetch_if.ctrl fetch_src,
    sqb_enc_fetch_if.ctrl fetch_side,
    sqb_enc_coef_if.ctrl  coef,
    sqb_enc_out_if.ctrl   out,
    sqb_enc_err_if.ctrl   err_rd,
    sqb_enc_err_if.ctrl   err_wr
);
  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_START,
    STATE_RUN,
    STATE_DRAIN,
    STATE_TEARDOWN,
    STATE_HALTED
  } state_e;

  state_e state;
  frame_cfg_t cfg;
  logic aborting;

  // Frame geometry
  logic [MB_COL_W:0] mb_cols;
  logic [MB_ROW_W:0] mb_rows;
  logic [7:0] slice_rows;

  // Walk of the macroblock that mode decision takes next
  logic [MB_COL_W-1:0] mx;
  logic [MB_ROW_W-1:0] my;
  logic [MB_ADDR_W-1:0] addr;
  logic [7:0] slice_row;
  logic walk_done;
  logic last_column;
  logic last_row;
  logic slice_last_row;
  mb_pos_t pos;
  logic present;
  logic handover;

  // Macroblocks in flight
  logic [MB_ADDR_W:0] taken_count;
  logic [MB_ADDR_W:0] decided_count;
  logic [MB_ADDR_W:0] committed_count;
  logic [MB_ADDR_W:0] coded_count;
  logic finished;
  logic done_ready;
  logic stopped;
  logic [MB_ADDR_W-1:0] current_addr;
  logic coder_last;
  logic stream_flushed;
  logic stages_idle;
  logic dma_idle;

  // Errors
  logic error_in;
  stream_e error_stream;
  logic [1:0] error_resp;
  logic error_overflow;
  logic error_held;

  // Geometry of the frame
  assign mb_cols = (MB_COL_W + 1)'(cfg.width >> 4);
  assign mb_rows = (MB_ROW_W + 1)'((cfg.height + DIM_W'(15)) >> 4);
  assign slice_rows = (cfg.slice_rows == '0 || cfg.slice_rows >= 8'(mb_rows)) ?
      8'(mb_rows) : cfg.slice_rows;

  // Position and neighbour availability; slices are whole rows, so only the row above can be
  // in another slice
  assign last_column = (MB_COL_W + 1)'(mx) == mb_cols - (MB_COL_W + 1)'(1);
  assign last_row = (MB_ROW_W + 1)'(my) == mb_rows - (MB_ROW_W + 1)'(1);
  assign slice_last_row = (slice_row == slice_rows - 8'd1) || last_row;

  always_comb begin
    pos.addr = addr;
    pos.mx = mx;
    pos.my = my;
    pos.first_in_slice = (mx == '0) && (slice_row == '0);
    pos.last_in_slice = last_column && slice_last_row;
    pos.last_in_frame = last_column && last_row;
    pos.avail_a = (mx != '0);
    pos.avail_b = (slice_row != '0);
    pos.avail_c = (slice_row != '0) && !last_column;
    pos.avail_d = (slice_row != '0) && (mx != '0);
  end

  // Hand a macroblock to mode decision once every fetcher holds its data
  assign present = fetch_win.present && fetch_src.present && fetch_side.present;
  assign mb.valid = (state == STATE_RUN) && !walk_done && present;
  assign mb.pos = pos;
  assign handover = mb.valid && mb.ready;

  assign fetch_win.pos = pos;
  assign fetch_src.pos = pos;
  assign fetch_side.pos = pos;
  assign fetch_win.take = handover;
  assign fetch_src.take = handover;
  assign fetch_side.take = handover;
  assign fetch_win.retire = mb.done;
  assign fetch_src.retire = mb.done;
  assign fetch_side.retire = mb.done;

  assign ctl.wait_fetch = (state == STATE_RUN) && !walk_done && mb.ready && !present;

  // Raster walk with slice rows
  always_ff @(posedge clk) begin
    if (!rst_n || queue.pop) begin
      mx <= '0;
      my <= '0;
      addr <= '0;
      slice_row <= '0;
      walk_done <= 1'b0;
    end else if (handover) begin
      addr <= addr + MB_ADDR_W'(1);
      if (last_column) begin
        mx <= '0;
        my <= my + MB_ROW_W'(1);
        slice_row <= slice_last_row ? 8'd0 : slice_row + 8'd1;
        walk_done <= last_row;
      end else begin
        mx <= mx + MB_COL_W'(1);
      end
    end
  end

  // Count macroblocks through mode decision and note the end of coding and streaming. The counts
  // also clear in the start cycle, because the units still show the last frame's flags until its
  // end.
  always_ff @(posedge clk) begin
    if (!rst_n || queue.pop || frame.start) begin
      taken_count <= '0;
      decided_count <= '0;
      committed_count <= '0;
      coded_count <= '0;
      current_addr <= '0;
      coder_last <= 1'b0;
      stream_flushed <= 1'b0;
    end else begin
      if (handover) begin
        taken_count  <= taken_count + (MB_ADDR_W + 1)'(1);
        current_addr <= addr;
      end
      if (mb.done) begin
        decided_count <= decided_count + (MB_ADDR_W + 1)'(1);
      end
      if (coef.commit) begin
        committed_count <= committed_count + (MB_ADDR_W + 1)'(1);
      end
      if (coef.taken) begin
        coded_count <= coded_count + (MB_ADDR_W + 1)'(1);
      end
      if (coef.taken && coef.taken_last) begin
        coder_last <= 1'b1;
      end
      if (out.flushed) begin
        stream_flushed <= 1'b1;
      end
    end
  end

  // Idle stages and DMA directions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stages_idle <= 1'b0;
      dma_idle <= 1'b0;
    end else begin
      stages_idle <= (taken_count == decided_count) && (committed_count == coded_count) &&
          !coef.commit && !coef.taken && !mb.done && !handover;
      dma_idle <= err_rd.idle && err_wr.idle;
    end
  end

  // Sample the DMA idle flags only after every producer has finished, a cycle after the stream
  // buffer was seen empty, so that no beat is still on its way into the write DMA. In teardown
  // the flags count from its second cycle, when every unit has seen frame.stop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished <= 1'b0;
      done_ready <= 1'b0;
      stopped <= 1'b0;
    end else begin
      finished <= coder_last && stream_flushed && stages_idle && (state == STATE_DRAIN);
      done_ready <= finished && err_rd.idle && err_wr.idle && (state == STATE_DRAIN);
      stopped <= (state == STATE_TEARDOWN);
    end
  end

  // First error of the frame, read before write before overflow
  assign error_in = err_rd.error || err_wr.error || out.overflow;

  always_comb begin
    error_stream = STREAM_OUT;
    error_resp = RESP_OKAY;
    error_overflow = 1'b0;
    if (err_rd.error) begin
      error_stream = err_rd.stream;
      error_resp   = err_rd.resp;
    end else if (err_wr.error) begin
      error_stream = err_wr.stream;
      error_resp   = err_wr.resp;
    end else begin
      error_overflow = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.error_stream <= STREAM_SIDE;
      ctl.error_resp <= RESP_OKAY;
      ctl.error_overflow <= 1'b0;
      ctl.error_mb <= '0;
      error_held <= 1'b0;
    end else if (queue.pop) begin
      error_held <= 1'b0;
    end else if (error_in && !error_held && (state == STATE_RUN || state == STATE_DRAIN)) begin
      ctl.error_stream <= error_stream;
      ctl.error_resp <= error_resp;
      ctl.error_overflow <= error_overflow;
      ctl.error_mb <= current_addr;
      error_held <= 1'b1;
    end
  end

  // Frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      cfg <= '0;
      aborting <= 1'b0;
      frame.start <= 1'b0;
      frame.running <= 1'b0;
      frame.stop <= 1'b0;
      ctl.frame_done <= 1'b0;
      ctl.frame_error <= 1'b0;
      ctl.abort_done <= 1'b0;
    end else begin
      frame.start <= 1'b0;
      ctl.frame_done <= 1'b0;
      ctl.frame_error <= 1'b0;
      ctl.abort_done <= 1'b0;

      case (state)
        STATE_IDLE: begin
          if (ctl.abort) begin
            ctl.abort_done <= 1'b1;
          end else if (ctl.enable && queue.valid && !ctl.abort_done) begin
            cfg <= queue.cfg;
            frame.start <= 1'b1;
            state <= STATE_START;
          end
        end
        STATE_START: begin
          if (ctl.abort) begin
            aborting <= 1'b1;
            frame.stop <= 1'b1;
            state <= STATE_TEARDOWN;
          end else begin
            frame.running <= 1'b1;
            state <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (ctl.abort || error_in) begin
            aborting <= ctl.abort;
            frame.running <= 1'b0;
            frame.stop <= 1'b1;
            state <= STATE_TEARDOWN;
          end else if (walk_done) begin
            state <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (ctl.abort || error_in) begin
            aborting <= ctl.abort;
            frame.running <= 1'b0;
            frame.stop <= 1'b1;
            state <= STATE_TEARDOWN;
          end else if (done_ready) begin
            ctl.frame_done <= 1'b1;
            frame.running <= 1'b0;
            state <= STATE_IDLE;
          end
        end
        STATE_TEARDOWN: begin
          if (ctl.abort) begin
            aborting <= 1'b1;
          end
          if (stopped && stages_idle && dma_idle) begin
            frame.stop <= 1'b0;
            if (aborting || ctl.abort) begin
              ctl.abort_done <= 1'b1;
              ctl.frame_error <= error_held;
              aborting <= 1'b0;
              state <= STATE_IDLE;
            end else begin
              ctl.frame_error <= 1'b1;
              state <= STATE_HALTED;
            end
          end
        end
        STATE_HALTED: begin
          if (ctl.abort) begin
            ctl.abort_done <= 1'b1;
            state <= STATE_IDLE;
          end else if (ctl.resume) begin
            state <= STATE_IDLE;
          end
        end
        default: begin
          frame.running <= 1'b0;
          frame.stop <= 1'b0;
          state <= STATE_IDLE;
        end
      endcase
    end
  end

  // Take the frame from the queue in the cycle it starts
  // The host port empties the queue in the cycle after an abort completes, so take nothing then
  assign queue.pop = (state == STATE_IDLE) && !ctl.abort && !ctl.abort_done && ctl.enable &&
      queue.valid;

  // Settings to the units. frame.running and frame.stop are flops set with the state, because
  // they fan out to every unit and a decode of the state missed the clock in the stream writer.
  assign frame.cfg = cfg;

  // Status
  assign ctl.busy = (state != STATE_IDLE) && (state != STATE_HALTED);
  assign ctl.halted = (state == STATE_HALTED);
  assign ctl.aborting = (state == STATE_TEARDOWN) && aborting;
  assign ctl.frame_start = frame.start;
  assign ctl.frame_id = cfg.frame_id;
endmodule
