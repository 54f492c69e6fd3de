// Write DMA proof harness

module sqb_enc_dma_wr_formal
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input logic start,
    input logic stop,
    input frame_cfg_t cfg_in,

    // Reconstructed rows from mode decision
    input logic rec_valid,
    input logic rec_chroma,
    input logic [3:0] rec_row,
    input logic [AXI_DW-1:0] rec_data,
    input logic rec_commit,

    // Stream buffer
    input logic stream_push,
    input logic stream_final,
    input logic stream_overflow,
    input logic [AXI_DW-1:0] stream_data,
    input logic [AXI_STRBW-1:0] stream_strb,
    input logic stream_last,

    // Memory write port
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,

    // Burst to follow
    input logic pick
);
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned ORDER_W = 6;
  localparam int unsigned LEVEL_W = $clog2(STREAM_BEATS + 1);
  localparam int unsigned WAIT_W = 4;
  localparam int unsigned START_WAIT = 4;

  sqb_enc_frame_if frame ();
  sqb_enc_rec_if rec ();
  sqb_enc_out_if out ();
  sqb_enc_err_if err ();

  logic [AXI_AW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [AXI_DW-1:0] m_axi_wdata;
  logic [AXI_STRBW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic booted = 1'b0;

  // Hold the frame settings from the start, as frame control does
  frame_cfg_t cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (start) begin
      cfg <= cfg_in;
    end
  end

  assign frame.cfg = start ? cfg_in : cfg;
  assign frame.start = start;
  assign frame.stop = stop;
  assign frame.running = 1'b1;

  // Mode decision writes the rows of one macroblock, then commits it, in raster order
  logic [MB_COL_W-1:0] rec_mx;
  logic rows_started;
  logic [MB_COL_W:0] mb_cols;

  assign mb_cols = (MB_COL_W + 1)'(frame.cfg.width >> 4);
  assign rec.wr_valid = rec_valid;
  assign rec.wr_chroma = rec_chroma;
  assign rec.wr_row = rec_row;
  assign rec.wr_mx = rec_mx;
  assign rec.wr_data = rec_data;
  assign rec.commit = rec_commit;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      rec_mx <= '0;
      rows_started <= 1'b0;
    end else if (rec_commit) begin
      rows_started <= 1'b0;
      rec_mx <= ((MB_COL_W + 1)'(rec_mx) == mb_cols - (MB_COL_W + 1)'(1)) ? '0 :
          rec_mx + MB_COL_W'(1);
    end else if (rec_valid) begin
      rows_started <= 1'b1;
    end
  end

  // Stream buffer: beats enter while the frame's stream lasts and leave only to the DMA, and a
  // frame start empties it
  logic [LEVEL_W-1:0] level;
  logic final_beat;
  logic overflow;
  logic stream_pop;

  assign stream_pop = out.beat_valid && out.beat_ready;
  assign out.level = level;
  assign out.final_beat = final_beat;
  assign out.beat_valid = (level != '0);
  assign out.beat_data = stream_data;
  assign out.beat_strb = stream_strb;
  assign out.beat_last = stream_last;
  assign out.overflow = overflow;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      level <= '0;
      final_beat <= 1'b0;
      overflow <= 1'b0;
    end else begin
      level <= level + LEVEL_W'(stream_push) - LEVEL_W'(stream_pop);
      if (stream_final) begin
        final_beat <= 1'b1;
      end
      if (stream_overflow) begin
        overflow <= 1'b1;
      end
    end
  end

  sqb_enc_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .rec          (rec),
      .out          (out),
      .err          (err),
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

  // Count bursts on the port
  logic aw_waiting;
  logic aw_new;
  logic w_take;
  logic w_last;
  logic [ORDER_W-1:0] appeared;
  logic [ORDER_W-1:0] completed;
  logic [OPEN_W-1:0] writes_open;
  logic [OPEN_W-1:0] responses_owed;

  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign w_last = w_take && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
      appeared <= '0;
      completed <= '0;
      writes_open <= '0;
      responses_owed <= '0;
    end else begin
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      appeared <= appeared + ORDER_W'(aw_new);
      completed <= completed + ORDER_W'(w_last);
      writes_open <= writes_open + OPEN_W'(aw_new) - OPEN_W'(m_axi_bvalid && m_axi_bready);
      responses_owed <= responses_owed + OPEN_W'(w_last) - OPEN_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  // Note the first frame start, and a teardown or an error response since the latest
  logic started;
  logic torn_down;
  logic failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (start) begin
      started <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      torn_down <= 1'b0;
      failed <= 1'b0;
    end else begin
      torn_down <= torn_down || stop;
      failed <= failed || (m_axi_bvalid && m_axi_bresp[1]);
    end
  end

  // Keep to the rules of frame control, mode decision, the stream buffer and the memory. Rows and
  // beats arrive only after a frame start, and only a frame that was stopped or failed can leave
  // beats in the stream buffer at the next start.
  always_comb begin
    if (rst_n && start) begin
      a_start_idle : assume (err.idle && !stop && !rows_started);
      a_start_stream : assume (level == '0 || torn_down || failed);
      a_width :
      assume (cfg_in.width >= DIM_W'(16) && cfg_in.width <= DIM_W'(64) && cfg_in.width[3:0] == '0);
      a_out_base : assume (cfg_in.out_base[3:0] == '0);
    end
    if (rst_n && rec_valid) begin
      a_rec_space : assume (rows_started || rec.space);
      a_rec_one : assume (!rec_commit && !start && started);
    end
    if (rst_n && rec_commit) begin
      a_rec_commit : assume (rows_started && !start && started);
    end
    if (rst_n && stream_push) begin
      a_stream_room : assume (int'(level) < STREAM_BEATS && !final_beat && !start && started);
    end
    if (rst_n && stream_overflow) begin
      a_stream_overflow : assume (started && !start);
    end
    if (rst_n && m_axi_bvalid) begin
      a_response_owed : assume (responses_owed != '0);
    end
  end

  // Follow one burst, picked freely, from its address to its last beat
  logic following;
  logic [ORDER_W-1:0] followed;
  logic [7:0] followed_len;
  logic [7:0] followed_beats;
  logic followed_beat;
  logic [7:0] beat_len;
  logic [7:0] beat_index;

  assign followed_beat = w_take && (following ? completed == followed :
                                    aw_new && pick && completed == appeared);
  assign beat_len = following ? followed_len : m_axi_awlen;
  assign beat_index = following ? followed_beats : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      following <= 1'b0;
      followed <= '0;
      followed_len <= '0;
      followed_beats <= '0;
    end else begin
      if (!following && aw_new && pick) begin
        following <= 1'b1;
        followed <= appeared;
        followed_len <= m_axi_awlen;
      end
      if (followed_beat) begin
        followed_beats <= beat_index + 8'd1;
        if (m_axi_wlast) begin
          following <= 1'b0;
          followed_beats <= '0;
        end
      end
    end
  end

  // Count the cycles in which a burst owes data and none is offered
  logic in_burst;
  logic owed;
  logic [WAIT_W-1:0] waited;

  assign owed = (appeared + ORDER_W'(aw_new)) != completed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      waited   <= '0;
    end else begin
      if (w_take) begin
        in_burst <= !m_axi_wlast;
      end
      waited <= (owed && !m_axi_wvalid) ? waited + WAIT_W'(1) : '0;
    end
  end

  // Beats, outstanding bursts and completion
  always_comb begin
    if (rst_n) begin
      if (w_take) begin
        p_wr_beat_has_address : assert (completed != appeared || aw_new);
      end
      if (followed_beat) begin
        p_wr_burst_beats : assert (m_axi_wlast == (beat_index == beat_len));
      end
      p_wr_outstanding : assert (int'(writes_open) <= MAX_OUTSTANDING);
      if (in_burst) begin
        p_wr_burst_steady : assert (m_axi_wvalid);
      end
      p_wr_burst_starts : assert (int'(waited) < START_WAIT);
    end
  end

  // Reach a followed burst's end behind another burst, after a teardown and after an error
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_wr_burst_end : cover (followed_beat && m_axi_wlast && beat_len != '0 && followed != '0);
      c_wr_torn_down : cover (w_last && torn_down && completed != '0);
      c_wr_failed : cover (w_last && failed && u_dma_wr.order_count > 3'd1);
    end
  end
endmodule
