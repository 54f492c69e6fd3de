// Frame control unit testbench

module sqb_hdr_ctrl_tb
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue head
    input logic queue_valid,
    output logic queue_ready,
    input logic [$bits(frame_t)-1:0] queue_frame,

    // Requests and state
    input logic enable,
    input logic abort,
    input logic resume,
    output logic busy,
    output logic halted,
    output logic aborting,
    output logic run_valid,
    output logic run_bank,
    output logic done,
    output logic [15:0] done_id,
    output logic error,
    output logic [2:0] error_stream,
    output logic [1:0] error_resp,
    output logic [15:0] error_id,
    output logic abort_done,
    output logic [COUNT_W-1:0] perf_cycles,
    output logic [COUNT_W-1:0] perf_wait_e0,
    output logic [COUNT_W-1:0] perf_wait_e1,
    output logic [COUNT_W-1:0] perf_wait_e2,
    output logic [COUNT_W-1:0] perf_wait_ref,
    output logic [COUNT_W-1:0] perf_wait_out,

    // Running frame
    output logic [$bits(frame_t)-1:0] cfg_frame,
    output logic cfg_start,
    output logic cfg_active,

    // Pixel streams
    input logic [READ_STREAMS-1:0] px_valid,
    input logic [PIX_W-1:0] px_e0_data,
    input logic [PIX_W-1:0] px_e1_data,
    input logic [PIX_W-1:0] px_e2_data,
    input logic [PIX_W-1:0] px_ref_data,
    output logic [READ_STREAMS-1:0] px_take,

    // Slots
    output logic slot_valid,
    output logic [X_W-1:0] slot_x,
    output logic [Y_W-1:0] slot_y,
    output logic slot_flush,
    output logic [PIX_W-1:0] slot_e0,
    output logic [PIX_W-1:0] slot_e1,
    output logic [PIX_W-1:0] slot_e2,
    output logic [PIX_W-1:0] slot_ref,

    // Read DMA
    output logic rd_start,
    output logic rd_stop,
    input logic rd_idle,
    input logic rd_error,
    input logic [2:0] rd_error_stream,
    input logic [1:0] rd_error_resp,

    // Write DMA
    output logic wr_start,
    output logic wr_stop,
    input logic wr_credit,
    input logic wr_done,
    input logic wr_idle,
    input logic wr_error,
    input logic [2:0] wr_error_stream,
    input logic [1:0] wr_error_resp
);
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

  // Queue head
  assign queue.valid = queue_valid;
  assign queue.frame = frame_t'(queue_frame);
  assign queue_ready = queue.ready;

  // Requests and state
  assign ctl.enable = enable;
  assign ctl.abort = abort;
  assign ctl.resume = resume;
  assign busy = ctl.busy;
  assign halted = ctl.halted;
  assign aborting = ctl.aborting;
  assign run_valid = ctl.run_valid;
  assign run_bank = ctl.run_bank;
  assign done = ctl.done;
  assign done_id = ctl.done_id;
  assign error = ctl.error;
  assign error_stream = ctl.error_stream;
  assign error_resp = ctl.error_resp;
  assign error_id = ctl.error_id;
  assign abort_done = ctl.abort_done;
  assign perf_cycles = ctl.perf_cycles;
  assign perf_wait_e0 = ctl.perf_wait_stream[0];
  assign perf_wait_e1 = ctl.perf_wait_stream[1];
  assign perf_wait_e2 = ctl.perf_wait_stream[2];
  assign perf_wait_ref = ctl.perf_wait_stream[3];
  assign perf_wait_out = ctl.perf_wait_out;

  // Running frame
  assign cfg_frame = cfg.frame;
  assign cfg_start = cfg.start;
  assign cfg_active = cfg.active;

  // Pixel streams
  assign px_e0.valid = px_valid[0];
  assign px_e1.valid = px_valid[1];
  assign px_e2.valid = px_valid[2];
  assign px_ref.valid = px_valid[3];
  assign px_e0.data = px_e0_data;
  assign px_e1.data = px_e1_data;
  assign px_e2.data = px_e2_data;
  assign px_ref.data = px_ref_data;
  assign px_take = {px_ref.take, px_e2.take, px_e1.take, px_e0.take};

  // Slots
  assign slot_valid = slot.valid;
  assign slot_x = slot.pos.x;
  assign slot_y = slot.pos.y;
  assign slot_flush = slot.pos.flush;
  assign slot_e0 = slot.sample[0];
  assign slot_e1 = slot.sample[1];
  assign slot_e2 = slot.sample[2];
  assign slot_ref = slot.sample[3];

  // Read DMA
  assign rd_start = rd.start;
  assign rd_stop = rd.stop;
  assign rd.idle = rd_idle;
  assign rd.error = rd_error;
  assign rd.error_stream = stream_e'(rd_error_stream);
  assign rd.error_resp = rd_error_resp;

  // Write DMA
  assign wr_start = wr.start;
  assign wr_stop = wr.stop;
  assign wr.credit = wr_credit;
  assign wr.done = wr_done;
  assign wr.idle = wr_idle;
  assign wr.error = wr_error;
  assign wr.error_stream = stream_e'(wr_error_stream);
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
endmodule
