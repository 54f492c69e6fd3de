// Frame order proof harness

module sqb_enc_order_formal
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame queue and commands
    input logic queue_valid,
    input frame_cfg_t queue_cfg,
    input logic enable,
    input logic abort,
    input logic resume,

    // Fetchers
    input logic [2:0] present,
    input logic [2:0] req_valid,
    input logic [2:0][AXI_AW-1:0] req_addr,
    input logic [2:0][BURST_W-1:0] req_beats,

    // Mode decision and the entropy coder
    input logic mb_ready,
    input logic mb_done,
    input logic coef_commit,
    input logic coef_taken,
    input logic rec_valid,
    input logic rec_chroma,
    input logic [3:0] rec_row,
    input logic [AXI_DW-1:0] rec_data,

    // Stream buffer
    input logic stream_push,
    input logic stream_final,
    input logic stream_overflow,
    input logic [AXI_DW-1:0] stream_data,
    input logic [AXI_STRBW-1:0] stream_strb,

    // Memory port
    input logic m_axi_arready,
    input logic [AXI_IDW-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid
);
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned LEVEL_W = $clog2(STREAM_BEATS + 1);

  sqb_enc_queue_if queue ();
  sqb_enc_ctl_if ctl ();
  sqb_enc_frame_if frame ();
  sqb_enc_mb_if mb ();
  sqb_enc_fetch_if fetch_win ();
  sqb_enc_fetch_if fetch_src ();
  sqb_enc_fetch_if fetch_side ();
  sqb_enc_coef_if coef ();
  sqb_enc_out_if out ();
  sqb_enc_err_if err_rd ();
  sqb_enc_err_if err_wr ();
  sqb_enc_rdreq_if rd_win ();
  sqb_enc_rdreq_if rd_src ();
  sqb_enc_rdreq_if rd_side ();
  sqb_enc_rec_if rec ();

  logic [AXI_AW-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [AXI_AW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [AXI_DW-1:0] m_axi_wdata;
  logic [AXI_STRBW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic booted = 1'b0;

  // Drive the host side
  assign queue.valid = queue_valid;
  assign queue.cfg = queue_cfg;
  assign ctl.enable = enable;
  assign ctl.abort = abort;
  assign ctl.resume = resume;

  // Fetchers hold their data freely and ask for reads only while the frame runs
  assign fetch_win.present = present[0];
  assign fetch_src.present = present[1];
  assign fetch_side.present = present[2];
  assign rd_win.req_valid = req_valid[0];
  assign rd_win.req_addr = req_addr[0];
  assign rd_win.req_beats = req_beats[0];
  assign rd_src.req_valid = req_valid[1];
  assign rd_src.req_addr = req_addr[1];
  assign rd_src.req_beats = req_beats[1];
  assign rd_side.req_valid = req_valid[2];
  assign rd_side.req_addr = req_addr[2];
  assign rd_side.req_beats = req_beats[2];

  // Mode decision takes one macroblock at a time, commits its coefficients, writes its rows,
  // then commits them with its done
  logic busy;
  logic coef_sent;
  logic rows_started;
  logic [MB_COL_W-1:0] busy_mx;

  assign mb.ready = mb_ready;
  assign mb.done = mb_done;
  assign coef.commit = coef_commit;
  assign rec.wr_valid = rec_valid;
  assign rec.wr_chroma = rec_chroma;
  assign rec.wr_row = rec_row;
  assign rec.wr_mx = busy_mx;
  assign rec.wr_data = rec_data;
  assign rec.commit = mb_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      coef_sent <= 1'b0;
      rows_started <= 1'b0;
      busy_mx <= '0;
    end else begin
      if (mb.valid && mb.ready) begin
        busy <= 1'b1;
        busy_mx <= mb.pos.mx;
      end
      if (coef_commit) begin
        coef_sent <= 1'b1;
      end
      if (rec_valid) begin
        rows_started <= 1'b1;
      end
      if (mb_done) begin
        busy <= 1'b0;
        coef_sent <= 1'b0;
        rows_started <= 1'b0;
      end
    end
  end

  // The entropy coder takes committed macroblocks in order and flags the frame's last
  logic [MB_ADDR_W:0] committed;
  logic [MB_ADDR_W:0] coded;
  logic [MB_ADDR_W:0] frame_mbs;
  logic coder_done;
  logic [1:0] frame_cols;
  logic [1:0] frame_rows;

  assign frame_cols = 2'(frame.cfg.width >> 4);
  assign frame_rows = 2'((frame.cfg.height + DIM_W'(15)) >> 4);
  assign frame_mbs = (MB_ADDR_W + 1)'(frame_cols) * (MB_ADDR_W + 1)'(frame_rows);
  assign coef.taken = coef_taken;
  assign coef.taken_last = coef_taken && (coded + (MB_ADDR_W + 1)'(1) == frame_mbs);
  assign coef.space = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      committed <= '0;
      coded <= '0;
      coder_done <= 1'b0;
    end else begin
      committed <= committed + (MB_ADDR_W + 1)'(coef_commit);
      coded <= coded + (MB_ADDR_W + 1)'(coef_taken);
      if (coef.taken_last) begin
        coder_done <= 1'b1;
      end
    end
  end

  // Stream buffer: beats enter while the frame's stream lasts, leave only to the DMA, and a
  // frame start empties it
  logic [LEVEL_W-1:0] level;
  logic final_beat;
  logic overflow;

  assign out.level = level;
  assign out.final_beat = final_beat;
  assign out.beat_valid = (level != '0);
  assign out.beat_data = stream_data;
  assign out.beat_strb = stream_strb;
  assign out.beat_last = 1'b0;
  assign out.overflow = overflow;
  assign out.flushed = final_beat && (level == '0) && !stream_push;

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      level <= '0;
      final_beat <= 1'b0;
      overflow <= 1'b0;
    end else begin
      level <= level + LEVEL_W'(stream_push) - LEVEL_W'(out.beat_valid && out.beat_ready);
      if (stream_final) begin
        final_beat <= 1'b1;
      end
      if (stream_overflow) begin
        overflow <= 1'b1;
      end
    end
  end

  sqb_enc_ctrl u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .queue     (queue),
      .ctl       (ctl),
      .frame     (frame),
      .mb        (mb),
      .fetch_win (fetch_win),
      .fetch_src (fetch_src),
      .fetch_side(fetch_side),
      .coef      (coef),
      .out       (out),
      .err_rd    (err_rd),
      .err_wr    (err_wr)
  );

  sqb_enc_dma_rd u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .rd_win       (rd_win),
      .rd_src       (rd_src),
      .rd_side      (rd_side),
      .err          (err_rd),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  sqb_enc_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .rec          (rec),
      .out          (out),
      .err          (err_wr),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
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

  // Count bursts on the memory port
  logic ar_waiting;
  logic aw_waiting;
  logic aw_new;
  logic ar_new;
  logic w_last;
  logic b_take;
  logic [OPEN_W-1:0] reads_open;
  logic [OPEN_W-1:0] writes_open;
  logic [OPEN_W-1:0] responses_owed;
  logic [OPEN_W-1:0] old_writes;

  assign ar_new = m_axi_arvalid && !ar_waiting;
  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign w_last = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      reads_open <= '0;
      writes_open <= '0;
      responses_owed <= '0;
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      reads_open <= reads_open + OPEN_W'(m_axi_arvalid && m_axi_arready) -
          OPEN_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + OPEN_W'(aw_new) - OPEN_W'(b_take);
      responses_owed <= responses_owed + OPEN_W'(w_last) - OPEN_W'(b_take);
    end
  end

  // Writes presented before the latest frame start that still lack their response; responses
  // return in order, so the oldest writes are answered first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_writes <= '0;
    end else if (frame.start) begin
      old_writes <= writes_open + OPEN_W'(aw_new) - OPEN_W'(b_take);
    end else if (b_take && old_writes != '0) begin
      old_writes <= old_writes - OPEN_W'(1);
    end
  end

  // Host, fetcher, stage and memory rules
  always_comb begin
    if (rst_n) begin
      if (queue_valid) begin
        a_width : assume (queue_cfg.width == DIM_W'(16) || queue_cfg.width == DIM_W'(32));
        a_height : assume (queue_cfg.height == DIM_W'(16) || queue_cfg.height == DIM_W'(32));
        a_out_base : assume (queue_cfg.out_base[3:0] == '0);
      end
      if (req_valid != '0) begin
        a_fetch_running : assume (frame.running && !frame.stop);
      end
      if (req_valid[0]) begin
        a_win_beats : assume (req_beats[0] != '0 && req_beats[0] <= BURST_W'(MAX_BURST));
      end
      if (req_valid[1]) begin
        a_src_beats : assume (req_beats[1] != '0 && req_beats[1] <= BURST_W'(MAX_BURST));
      end
      if (req_valid[2]) begin
        a_side_beats : assume (req_beats[2] != '0 && req_beats[2] <= BURST_W'(MAX_BURST));
      end
      if (mb_ready) begin
        a_decide_idle : assume (!busy);
      end
      if (coef_commit) begin
        a_coef_once : assume (busy && !coef_sent && !mb_done);
      end
      if (rec_valid) begin
        a_rec_rows : assume (busy && (rows_started || rec.space) && !mb_done);
      end
      if (mb_done) begin
        a_decide_done : assume (busy && coef_sent && rows_started);
      end
      if (coef_taken) begin
        a_coder_order : assume (coded < committed);
      end
      if (stream_push) begin
        a_stream_room :
        assume (int'(level) < STREAM_BEATS && !final_beat && frame.running && !frame.stop);
      end
      if (stream_final) begin
        a_stream_end : assume (coder_done && frame.running);
      end
      if (stream_overflow) begin
        a_stream_overflow : assume (frame.running && !frame.stop);
      end
      if (m_axi_rvalid) begin
        a_data_owed : assume (reads_open != '0);
      end
      if (m_axi_bvalid) begin
        a_response_owed : assume (responses_owed != '0);
      end
    end
  end

  // No read of a frame before the response of every write of the frames before it
  always_comb begin
    if (rst_n) begin
      if (frame.start) begin
        p_order_start : assert (writes_open == '0 && !m_axi_awvalid);
      end
      if (ar_new) begin
        p_order_read : assert (old_writes == '0);
      end
    end
  end

  // Reach a read of a frame that follows an aborted frame with writes
  logic wrote;
  logic [1:0] frames;
  logic aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote   <= 1'b0;
      frames  <= '0;
      aborted <= 1'b0;
    end else begin
      if (aw_new) begin
        wrote <= 1'b1;
      end
      if (frame.start && frames != 2'd3) begin
        frames <= frames + 2'd1;
      end
      if (ctl.abort_done) begin
        aborted <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_order_after_abort : cover (ar_new && wrote && frames == 2'd2 && aborted);
      c_order_wrote : cover (aw_new && frames == 2'd1);
      c_order_aborted : cover (ctl.abort_done && wrote);
      c_order_second : cover (frame.start && wrote);
    end
  end
endmodule
