// Frame ordering proof harness

module sqb_hdr_ctrl_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue head and host control
    input logic   queue_valid,
    input frame_t queue_frame,
    input logic   enable,
    input logic   abort,
    input logic   resume,

    // Stream heads and read DMA status
    input logic [READ_STREAMS-1:0] px_valid,
    input logic rd_idle,
    input logic rd_error,

    // Write DMA status, and its bursts on the memory port
    input logic wr_credit,
    input logic wr_done,
    input logic wr_idle,
    input logic wr_error,
    input logic address,
    input logic response
);
  localparam int unsigned OPEN_W = 5;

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

  logic [OPEN_W-1:0] writes_open;
  logic writing;
  logic booted = 1'b0;

  // Drive the free inputs
  assign queue.valid = queue_valid;
  assign queue.frame = queue_frame;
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
  assign rd.idle = rd_idle;
  assign rd.error = rd_error;
  assign rd.error_stream = STREAM_E0;
  assign rd.error_resp = RESP_SLVERR;
  assign wr.credit = wr_credit;
  assign wr.done = wr_done;
  assign wr.idle = wr_idle;
  assign wr.error = wr_error;
  assign wr.error_stream = STREAM_OUT;
  assign wr.error_resp = RESP_SLVERR;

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

  // Count bursts from their address to their response, and note the write DMA's writing time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + OPEN_W'(address) - OPEN_W'(response);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= 1'b0;
    end else if (wr.start) begin
      writing <= 1'b1;
    end else if (wr.done || wr.stop) begin
      writing <= 1'b0;
    end
  end

  // The write DMA keeps the rules that its own proof shows, and memory answers only owed bursts
  always_comb begin
    if (rst_n) begin
      if (wr_idle) begin
        a_idle_quiet : assume (writes_open == '0 && !address);
      end
      if (wr_done) begin
        a_done_quiet : assume (writes_open == '0 && !address && writing);
      end
      if (address) begin
        a_address_writing : assume (writing);
      end
      if (response) begin
        a_response_owed : assume (writes_open != '0);
      end
    end
  end

  // Check the unit
  sqb_hdr_ctrl_prop u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_start   (rd.start),
      .done       (ctl.done),
      .address    (address),
      .response   (response),
      .writes_open(writes_open)
  );
endmodule
