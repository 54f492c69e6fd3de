// Frame control proof harness

module sqb_hdr_ctrl_rules_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue head
    input logic queue_valid,
    input logic [DIM_W-1:0] queue_width,
    input logic [DIM_W-1:0] queue_height,
    input logic [1:0] queue_exposures,
    input logic queue_ref_enable,

    // Host requests
    input logic enable,
    input logic abort,
    input logic resume,

    // Pixel streams
    input logic [READ_STREAMS-1:0] px_valid,

    // DMA sides
    input logic rd_idle,
    input logic rd_error,
    input stream_e rd_error_stream,
    input logic [1:0] rd_error_resp,
    input logic wr_credit,
    input logic wr_done,
    input logic wr_idle,
    input logic wr_error,
    input stream_e wr_error_stream,
    input logic [1:0] wr_error_resp
);
  localparam int unsigned BEATS_W = CREDIT_W + 1;

  sqb_hdr_queue_if queue ();
  sqb_hdr_ctl_if ctl ();
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_px_if px_e0 ();
  sqb_hdr_px_if px_e1 ();
  sqb_hdr_px_if px_e2 ();
  sqb_hdr_px_if px_ref ();
  sqb_hdr_slot_if slot ();
  sqb_hdr_rd_if rd ();
  sqb_hdr_wr_if wr ();

  logic booted = 1'b0;
  logic rd_idle_before;
  logic wr_idle_before;
  logic rd_start_before;
  logic wr_start_before;
  logic beat_seen;
  logic last_seen;
  logic taken_once;
  logic [BEATS_W-1:0] beats;
  logic [READ_STREAMS-1:0] px_take;
  frame_t frame;

  // Queue entry with only the fields that frame control reads
  always_comb begin
    frame = '0;
    frame.width = queue_width;
    frame.height = queue_height;
    frame.exposures = queue_exposures;
    frame.ref_enable = queue_ref_enable;
  end

  assign queue.valid = queue_valid;
  assign queue.frame = frame;
  assign ctl.enable = enable;
  assign ctl.abort = abort;
  assign ctl.resume = resume;
  assign px_e0.valid = px_valid[0];
  assign px_e1.valid = px_valid[1];
  assign px_e2.valid = px_valid[2];
  assign px_ref.valid = px_valid[3];
  assign px_e0.data = '0;
  assign px_e1.data = '0;
  assign px_e2.data = '0;
  assign px_ref.data = '0;
  assign px_take = {px_ref.take, px_e2.take, px_e1.take, px_e0.take};
  assign rd.idle = rd_idle;
  assign rd.error = rd_error;
  assign rd.error_stream = rd_error_stream;
  assign rd.error_resp = rd_error_resp;
  assign wr.credit = wr_credit;
  assign wr.done = wr_done;
  assign wr.idle = wr_idle;
  assign wr.error = wr_error;
  assign wr.error_stream = wr_error_stream;
  assign wr.error_resp = wr_error_resp;

  sqb_hdr_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .queue (queue),
      .ctl   (ctl),
      .cfg   (cfg),
      .px_e0 (px_e0),
      .px_e1 (px_e1),
      .px_e2 (px_e2),
      .px_ref(px_ref),
      .slot  (slot),
      .rd    (rd),
      .wr    (wr)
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

  // Remember the previous cycle's idle and start signals
  always_ff @(posedge clk) begin
    rd_idle_before  <= rd_idle;
    wr_idle_before  <= wr_idle;
    rd_start_before <= rd.start;
    wr_start_before <= wr.start;
  end

  // Count output beats issued and not yet returned, from the take on
  assign beat_seen = slot.valid && (slot.pos.x[2:0] == 3'd2) && (slot.pos.y >= Y_W'(2));

  always_ff @(posedge clk) begin
    if (!rst_n || queue.ready) begin
      beats <= '0;
    end else begin
      beats <= beats + BEATS_W'(beat_seen) - BEATS_W'(wr_credit);
    end
  end

  // Note the frame's last slot, after which the write side may finish
  always_ff @(posedge clk) begin
    if (!rst_n || queue.ready) begin
      last_seen <= 1'b0;
    end else if (slot.valid && slot.pos.x == X_W'(cfg.frame.width + 1) &&
                 slot.pos.y == Y_W'(cfg.frame.height + 1)) begin
      last_seen <= 1'b1;
    end
  end

  // Note the first take since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_once <= 1'b0;
    end else if (queue.ready) begin
      taken_once <= 1'b1;
    end
  end

  // Frames within the push checks, and DMA sides that go busy only when started, return
  // credits only for beats they hold and finish only after the last slot
  always_comb begin
    if (booted && rst_n) begin
      a_width :
      assume (!queue_width[0] && queue_width >= DIM_W'(MIN_WIDTH) &&
                        queue_width <= DIM_W'(MAX_WIDTH));
      a_height :
      assume (!queue_height[0] && queue_height >= DIM_W'(MIN_HEIGHT) &&
                         queue_height <= DIM_W'(MAX_HEIGHT));
      a_exposures : assume (queue_exposures != 2'd0);
      a_rd_busy : assume (rd_idle || !rd_idle_before || rd_start_before);
      a_wr_busy : assume (wr_idle || !wr_idle_before || wr_start_before);
      a_credit_held : assume (!wr_credit || (beats != '0 && !wr_idle));
      a_done_last : assume (!wr_done || last_seen);
    end
  end

  // Frame control rules
  always_comb begin
    if (booted && rst_n) begin
      p_beats : assert (beats <= BEATS_W'(OUT_BEATS));
      p_start_after_writes : assert (!rd.start || wr_idle);
      p_starts_together : assert (cfg.start == rd.start && cfg.start == wr.start);
      p_take_rule :
      assert (!queue.ready || (queue_valid && enable && rd_idle && wr_idle &&
                                             !ctl.busy && !ctl.halted && !ctl.aborting));
      p_halted_idle : assert (!ctl.halted || (!ctl.busy && !ctl.aborting));
      p_slot_active : assert (!slot.valid || cfg.active);
      p_take_valid : assert ((px_take & ~px_valid) == '0);
      p_abort_done : assert (!ctl.abort_done || ctl.aborting);
      p_slot_column : assert (!slot.valid || slot.pos.x <= X_W'(cfg.frame.width + 1));
      p_slot_row : assert (!slot.valid || slot.pos.y <= Y_W'(cfg.frame.height + 1));
    end
  end

  // Invariants that make the rules inductive: free credits, beats held and the beat in the
  // slot register add up to the buffer, and the raster stays inside the frame
  always_comb begin
    if (booted && rst_n) begin
      p_credit_sum :
      assert (!taken_once || (BEATS_W'(u_ctrl.credits) + beats +
                                              BEATS_W'(beat_seen) == BEATS_W'(OUT_BEATS)));
      p_frame_width :
      assert (!taken_once || (!cfg.frame.width[0] &&
                                               cfg.frame.width >= DIM_W'(MIN_WIDTH) &&
                                               cfg.frame.width <= DIM_W'(MAX_WIDTH)));
      p_frame_height :
      assert (!taken_once || (!cfg.frame.height[0] &&
                                                cfg.frame.height >= DIM_W'(MIN_HEIGHT) &&
                                                cfg.frame.height <= DIM_W'(MAX_HEIGHT)));
      // State encodings follow the declaration order: 1 is run, and 3 is unused
      p_state_known : assert (u_ctrl.state != 2'd3);
      p_busy_taken : assert (!ctl.busy || taken_once);
      p_abort_held : assert (!ctl.busy || (u_ctrl.abort_pending == ctl.aborting));
      p_issuing_run : assert (!u_ctrl.issuing || u_ctrl.state == 2'd1);
      p_issuing_open : assert (!u_ctrl.issuing || !last_seen);
      p_column : assert (!ctl.busy || u_ctrl.column <= X_W'(cfg.frame.width + 1));
      p_row : assert (!ctl.busy || u_ctrl.row <= Y_W'(cfg.frame.height + 2));
      p_row_end : assert (!u_ctrl.issuing || u_ctrl.row <= Y_W'(cfg.frame.height + 1));
      p_flush_column :
      assert (!ctl.busy || u_ctrl.flush_column == (u_ctrl.column >= X_W'(cfg.frame.width)));
      p_flush_row :
      assert (!ctl.busy || u_ctrl.flush_row == (u_ctrl.row >= Y_W'(cfg.frame.height)));
    end
  end

  // Frame ends reached
  always_comb begin
    if (booted && rst_n) begin
      c_error : cover (ctl.error);
      c_abort_done : cover (ctl.abort_done && !ctl.error);
      c_error_and_abort : cover (ctl.error && ctl.abort_done);
      c_beat : cover (beat_seen);
    end
  end
endmodule
