// HDR write DMA

module sqb_hdr_dma_wr
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    sqb_hdr_cfg_if.unit cfg,
    sqb_hdr_wr_if.dma   wr,

    // Output pixels and statistics record
    sqb_hdr_out_if.sink  out,
    sqb_hdr_stats_if.dma stats,

    // Write address channel
    output logic [AXI_AW-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic m_axi_awvalid,
    input logic m_axi_awready,

    // Write data channel
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,

    // Write response channel
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready
);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_AW - BEAT_SHIFT;
  localparam int unsigned LEN_W = $clog2(MAX_BURST);
  localparam int unsigned LANE_W = $clog2(BEAT_PIXELS);
  localparam int unsigned LANE_BYTES = RAW_W / 8;
  localparam int unsigned HELD_W = $clog2(OUT_BEATS + 1);
  localparam int unsigned ENTRY_W = AXI_DW + AXI_STRBW;
  localparam int unsigned PENDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned STATS_W = $clog2(STATS_BEATS + 1);
  localparam int unsigned VISIBLE_DELAY = 2;

  typedef struct packed {
    logic stats;
    logic [LEN_W-1:0] len;
  } wtag_t;

  typedef struct packed {
    logic [AXI_STRBW-1:0] strobe;
    logic [AXI_DW-1:0] data;
  } entry_t;

  // Frame settings and state
  logic [X_W-1:0] width_last;
  logic [Y_W-1:0] height_last;
  logic [BEAT_ADDR_W-1:0] stats_addr;
  logic active;
  logic stopped;
  logic error_seen;
  logic halt;

  // Packer
  logic pixel;
  logic [LANE_W-1:0] lane;
  logic row_end;
  logic beat_full;
  logic [BEAT_PIXELS-1:0][RAW_W-1:0] pack_data;
  logic [BEAT_PIXELS-1:0][LANE_BYTES-1:0] pack_strobe;
  logic [BEAT_PIXELS-1:0][RAW_W-1:0] next_data;
  logic [BEAT_PIXELS-1:0][LANE_BYTES-1:0] next_strobe;
  logic pixels_done;
  logic [STATS_W-1:0] stats_count;
  logic stats_take;
  logic push_valid;
  entry_t push_entry;

  // Buffer
  logic [HELD_W-1:0] held;
  logic buffer_ready;
  logic head_valid;
  entry_t head_entry;
  logic [HELD_W-1:0] stored;
  logic pop;
  logic [VISIBLE_DELAY-1:0] visible;
  logic [HELD_W-1:0] loose;

  // Burst walk
  logic walking;
  logic settled;
  logic stats_phase;
  logic walk_load;
  logic record_load;
  logic [BEAT_ADDR_W-1:0] walk_base;
  logic [ROW_BEATS_W-1:0] walk_beats;
  logic [DIM_W-1:0] walk_rows;
  logic [BEAT_ADDR_W-1:0] addr;
  logic [BURST_W-1:0] size;
  logic row_done;
  logic last;
  logic grant;

  // Channels
  logic aw_valid;
  logic [AXI_AW-1:0] aw_addr;
  logic [LEN_W-1:0] aw_len;
  wtag_t wtag_in;
  wtag_t wtag;
  logic wtag_ready;
  logic wtag_valid;
  logic [PENDING_W-1:0] wtag_count;
  logic [LEN_W-1:0] w_beat;
  logic w_take;
  logic w_last;
  logic drain;
  logic [PENDING_W-1:0] out_pending;
  logic [PENDING_W-1:0] stats_pending;
  logic b_take;
  logic b_bad;
  logic b_stats;
  logic finished;

  // Latch the frame at start
  always_ff @(posedge clk) begin
    if (wr.start) begin
      width_last  <= X_W'(cfg.frame.width - 1'b1);
      height_last <= Y_W'(cfg.frame.height - 1'b1);
      stats_addr  <= cfg.frame.stats_base[AXI_AW-1:BEAT_SHIFT];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      stopped <= 1'b0;
      error_seen <= 1'b0;
    end else if (wr.start) begin
      active <= 1'b1;
      stopped <= 1'b0;
      error_seen <= 1'b0;
    end else begin
      if (wr.done) begin
        active <= 1'b0;
      end
      if (wr.stop) begin
        stopped <= 1'b1;
      end
      if (b_take && b_bad) begin
        error_seen <= 1'b1;
      end
    end
  end

  assign halt = stopped || error_seen || wr.stop;

  // Pack eight pixels a beat, with strobes on the live pixels of a row's last beat
  assign pixel = out.valid && active && !halt;
  assign lane = out.pos.x[LANE_W-1:0];
  assign row_end = (out.pos.x == width_last);
  assign beat_full = pixel && ((lane == LANE_W'(BEAT_PIXELS - 1)) || row_end);

  always_comb begin
    for (int l = 0; l < BEAT_PIXELS; l++) begin
      if (l == int'(lane)) begin
        next_data[l]   = RAW_W'(out.pixel);
        next_strobe[l] = '1;
      end else if (lane == '0) begin
        next_data[l]   = '0;
        next_strobe[l] = '0;
      end else begin
        next_data[l]   = pack_data[l];
        next_strobe[l] = pack_strobe[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pixel) begin
      pack_data   <= next_data;
      pack_strobe <= next_strobe;
    end
  end

  // Take the record once the frame's last beat is packed
  assign stats.ready = pixels_done && !halt && (stats_count != STATS_W'(STATS_BEATS)) &&
      (held != HELD_W'(OUT_BEATS));
  assign stats_take = stats.valid && stats.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || wr.start) begin
      pixels_done <= 1'b0;
      stats_count <= '0;
    end else begin
      if (beat_full && row_end && (out.pos.y == height_last)) begin
        pixels_done <= 1'b1;
      end
      if (stats_take) begin
        stats_count <= stats_count + 1'b1;
      end
    end
  end

  // Load the buffer input register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= beat_full || stats_take;
    end
  end

  always_ff @(posedge clk) begin
    if (stats_take) begin
      push_entry.data   <= stats.data;
      push_entry.strobe <= '1;
    end else if (beat_full) begin
      push_entry.data   <= next_data;
      push_entry.strobe <= next_strobe;
    end
  end

  // Count beats held, from the packer to the W channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(beat_full || stats_take) - HELD_W'(pop);
    end
  end

  // Buffer beats in the RAM FIFO. Its reads are decided from registered counts, so wready stays
  // off the RAM enable, and its head keeps up with a beat every cycle.
  sqb_ram_fifo #(
      .WIDTH (ENTRY_W),
      .DEPTH (OUT_BEATS),
      .BYPASS(1'b1)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (buffer_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_entry),
      .count    (stored)
  );

  // Count a beat towards a burst two cycles after it is written, so the burst can send it four
  // cycles after the write at the earliest. The FIFO shows a beat within three cycles of its write
  // once the beats ahead have left, so wvalid never drops inside a burst.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visible <= '0;
    end else begin
      visible <= {visible[VISIBLE_DELAY-2:0], push_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || wr.start) begin
      loose <= '0;
    end else begin
      loose <= loose + HELD_W'(visible[VISIBLE_DELAY-1]) - (grant ? HELD_W'(size) : '0);
    end
  end

  // Walk the output rows, then the record as one row of two bursts
  assign record_load = grant && last && !stats_phase;
  assign walk_load = wr.start || record_load;
  assign walk_base = wr.start ? cfg.frame.base[STREAM_OUT][AXI_AW-1:BEAT_SHIFT] : stats_addr;
  assign walk_beats = wr.start ?
      ROW_BEATS_W'((cfg.frame.width + DIM_W'(BEAT_PIXELS - 1)) >> LANE_W) :
      ROW_BEATS_W'(STATS_BEATS);
  assign walk_rows = wr.start ? cfg.frame.height : DIM_W'(1);

  sqb_hdr_dma_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (walk_load),
      .load_walk  (1'b1),
      .load_base  (walk_base),
      .load_stride(cfg.frame.stride[STREAM_OUT][AXI_AW-1:BEAT_SHIFT]),
      .load_beats (walk_beats),
      .load_rows  (walk_rows),
      .step       (grant),
      .walking    (walking),
      .ready      (settled),
      .addr       (addr),
      .size       (size),
      .row_done   (row_done),
      .last       (last)
  );

  assign grant = walking && settled && !halt && !aw_valid && wtag_ready &&
      ((out_pending + stats_pending) < PENDING_W'(MAX_OUTSTANDING)) && (loose >= HELD_W'(size));

  always_ff @(posedge clk) begin
    if (!rst_n || wr.start) begin
      stats_phase <= 1'b0;
    end else if (record_load) begin
      stats_phase <= 1'b1;
    end
  end

  // Address channel register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
    end else if (grant) begin
      aw_valid <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      aw_addr <= {addr, BEAT_SHIFT'(0)};
      aw_len  <= LEN_W'(size - 1'b1);
    end
  end

  assign m_axi_awaddr  = aw_addr;
  assign m_axi_awlen   = 8'(aw_len);
  assign m_axi_awvalid = aw_valid;

  // Send data in address order
  assign wtag_in.stats = stats_phase;
  assign wtag_in.len   = LEN_W'(size - 1'b1);

  sqb_fifo #(
      .WIDTH($bits(wtag_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_wtags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (wtag_ready),
      .in_data  (wtag_in),
      .out_valid(wtag_valid),
      .out_ready(w_last),
      .out_data (wtag),
      .count    (wtag_count)
  );

  assign m_axi_wvalid = wtag_valid && head_valid;
  assign m_axi_wdata = head_entry.data;
  assign m_axi_wstrb = head_entry.strobe;
  assign m_axi_wlast = (w_beat == wtag.len);
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign w_last = w_take && m_axi_wlast;

  // Drop the beats that no burst took once a stopped frame's bursts have their data
  assign drain = halt && !wtag_valid && head_valid;
  assign pop = w_take || drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_take) begin
      w_beat <= w_last ? '0 : w_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.credit <= 1'b0;
    end else begin
      wr.credit <= w_take && !wtag.stats;
    end
  end

  // Count bursts waiting for their responses; every record burst follows every row burst
  assign b_take  = m_axi_bvalid && m_axi_bready;
  assign b_bad   = m_axi_bresp[1];
  assign b_stats = (out_pending == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready  <= 1'b0;
      out_pending   <= '0;
      stats_pending <= '0;
    end else begin
      m_axi_bready <= 1'b1;
      out_pending <= out_pending + PENDING_W'(grant && !stats_phase) -
          PENDING_W'(b_take && !b_stats);
      stats_pending <= stats_pending + PENDING_W'(grant && stats_phase) -
          PENDING_W'(b_take && b_stats);
    end
  end

  // Report the first error, or the end of the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.error <= 1'b0;
    end else begin
      wr.error <= b_take && b_bad && !error_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take && b_bad && !error_seen) begin
      wr.error_stream <= b_stats ? STREAM_STATS : STREAM_OUT;
      wr.error_resp   <= m_axi_bresp;
    end
  end

  assign finished = active && !walking && !aw_valid && (out_pending == '0) &&
      (stats_pending == '0) && !halt && !(b_take && b_bad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.done <= 1'b0;
    end else begin
      wr.done <= finished && !wr.done && !wr.start;
    end
  end

  assign wr.idle = !aw_valid && (out_pending == '0) && (stats_pending == '0) && (held == '0);

  // The credits keep the buffer from filling, and the write tags mirror the pending counts; the
  // checker asserts both. The walk's row flag feeds only the cover points.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_state;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_state = ^{buffer_ready, stored, wtag_count, row_done};
endmodule
