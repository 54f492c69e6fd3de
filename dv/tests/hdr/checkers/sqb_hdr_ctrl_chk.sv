// Frame control checker

module sqb_hdr_ctrl_chk
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic queue_valid,
    input logic queue_ready,
    input logic enable,
    input logic abort,
    input logic busy,
    input logic halted,
    input logic aborting,
    input logic run_valid,
    input logic done,
    input logic error,
    input logic abort_done,
    input logic cfg_start,
    input logic cfg_active,
    input frame_t frame,
    input logic [READ_STREAMS-1:0] px_valid,
    input logic [READ_STREAMS-1:0] px_take,
    input logic slot_valid,
    input pos_t slot_pos,
    input logic rd_start,
    input logic rd_stop,
    input logic wr_start,
    input logic wr_stop,
    input logic wr_idle,
    input logic wr_credit,
    input logic [CREDIT_W-1:0] credits,
    input logic credit_take
);
  localparam int unsigned SLOT_COUNT_W = X_W + Y_W;
  localparam int unsigned BEATS_W = CREDIT_W + 1;

  logic [READ_STREAMS-1:0] used;
  logic [X_W-1:0] next_x;
  logic [Y_W-1:0] next_y;
  logic [SLOT_COUNT_W-1:0] slots;
  logic [SLOT_COUNT_W-1:0] frame_slots;
  logic [BEATS_W-1:0] beats_held;
  logic beat_slot;

  assign used = {frame.ref_enable, &frame.exposures, frame.exposures[1], 1'b1};
  assign frame_slots = SLOT_COUNT_W'((frame.height + 2) * (frame.width + 2));
  assign beat_slot = slot_valid && (slot_pos.x[2:0] == 3'd2) && (slot_pos.y >= Y_W'(2));

  // Follow the raster and count slots and held output beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_x <= '0;
      next_y <= '0;
      slots <= '0;
      beats_held <= '0;
    end else if (cfg_start) begin
      next_x <= '0;
      next_y <= '0;
      slots <= '0;
      beats_held <= '0;
    end else begin
      if (slot_valid) begin
        slots <= slots + SLOT_COUNT_W'(1'b1);
        if (next_x == X_W'(frame.width + 1)) begin
          next_x <= '0;
          next_y <= next_y + Y_W'(1'b1);
        end else begin
          next_x <= next_x + X_W'(1'b1);
        end
      end
      beats_held <= beats_held + BEATS_W'(beat_slot) - BEATS_W'(wr_credit);
    end
  end

  // Slots in raster order, only while a frame is active
  a_slot_active :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> cfg_active);
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> (slot_pos.x == next_x) && (slot_pos.y == next_y));
  a_slot_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid |-> slot_pos.flush == ((slot_pos.x >= X_W'(frame.width)) ||
                                        (slot_pos.y >= Y_W'(frame.height))));
  a_slot_end :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid |-> slot_pos.y <= Y_W'(frame.height + 1));

  // Pixels come from every used stream at once
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (px_take & ~px_valid) == '0);
  a_take_used :
  assert property (@(posedge clk) disable iff (!rst_n) (px_take != '0) |-> (px_take == used));
  a_pixel_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid && !slot_pos.flush) |-> $past(
      px_take == used
  ));
  a_flush_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid && slot_pos.flush) |-> $past(
      px_take == '0
  ));
  a_take_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (px_take != '0) |=> slot_valid && !slot_pos.flush);

  // Credits stay within the output buffer
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(OUT_BEATS));
  a_credit_free :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credits != '0);
  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_credit && !credit_take) |-> credits != CREDIT_W'(OUT_BEATS));
  a_beats_held :
  assert property (@(posedge clk) disable iff (!rst_n) beats_held <= BEATS_W'(OUT_BEATS));

  // No start while the previous frame's writes are outstanding
  a_start_writes :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_start || rd_start) |-> wr_idle);
  a_start_take :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_start |-> $past(
      queue_ready
  ) && rd_start && wr_start);
  a_read_start_write_start :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start == wr_start);
  a_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_ready |-> queue_valid && enable && !halted && !aborting && !busy);

  // Every slot of a completed frame
  a_frame_slots :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> slots == frame_slots);

  // Teardown holds the stops and issues nothing after its first cycle
  a_stop_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_stop && busy) |=> rd_stop || !busy);
  a_stop_both :
  assert property (@(posedge clk) disable iff (!rst_n) rd_stop == wr_stop);
  a_stop_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_stop && $past(rd_stop)) |-> !slot_valid);

  // One pulse at each frame end, and a frame that stays put while it runs
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) error |=> !error);
  a_frame_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (busy && $past(busy)) |-> $stable(frame));

  // State consistency
  a_busy_run :
  assert property (@(posedge clk) disable iff (!rst_n) (busy == run_valid) && (busy == cfg_active));
  a_halted_idle :
  assert property (@(posedge clk) disable iff (!rst_n) halted |-> !busy && !aborting);
  a_stop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_stop || wr_stop) |-> busy);
  a_end_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (done || error || abort_done) |-> !busy);
  a_abort_done :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> aborting);
  a_aborting_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(aborting) |-> $past(abort));
  a_aborting_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(aborting) |-> $past(abort_done));
endmodule
