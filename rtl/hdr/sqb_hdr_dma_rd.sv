// HDR read DMA

module sqb_hdr_dma_rd
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    sqb_hdr_cfg_if.unit cfg,
    sqb_hdr_rd_if.dma   rd,

    // Pixel heads
    sqb_hdr_px_if.stream px_e0,
    sqb_hdr_px_if.stream px_e1,
    sqb_hdr_px_if.stream px_e2,
    sqb_hdr_px_if.stream px_ref,

    // Read address channel
    output logic [AXI_AW-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic m_axi_arvalid,
    input logic m_axi_arready,

    // Read data channel
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);
  localparam int unsigned STREAMS = READ_STREAMS;
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_AW - BEAT_SHIFT;
  localparam int unsigned LEN_W = $clog2(MAX_BURST);
  localparam int unsigned LANE_W = $clog2(BEAT_PIXELS);
  localparam int unsigned RESERVE_W = $clog2(STREAM_BEATS + 1);
  localparam int unsigned PROGRESS_W = $clog2(MAX_HEIGHT * ROW_BEATS + 1);
  localparam int unsigned TAG_COUNT_W = $clog2(MAX_OUTSTANDING + 1);

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [LEN_W-1:0] len;
  } tag_t;

  // Frame settings
  logic [STREAMS-1:0] frame_used;
  logic [ROW_BEATS_W-1:0] frame_beats;
  logic stopped;
  logic error_seen;
  logic halt;

  // Burst walk per stream
  logic [STREAMS-1:0] walking;
  logic [STREAMS-1:0] sized;
  logic [STREAMS-1:0] settled;
  logic [STREAMS-1:0][BEAT_ADDR_W-1:0] addr;
  logic [STREAMS-1:0][BURST_W-1:0] size;
  logic [STREAMS-1:0] row_done;
  logic [STREAMS-1:0] last;
  logic [STREAMS-1:0] room;
  logic [STREAMS-1:0][RESERVE_W-1:0] reserved;
  logic [STREAMS-1:0][PROGRESS_W-1:0] progress;

  // Arbitration
  logic [STREAMS-1:0] eligible;
  logic [STREAMS-1:0][STREAMS-1:0] first;
  logic [STREAMS-1:0] grant;
  logic issue_open;
  logic any_grant;
  logic [STREAM_W-1:0] grant_stream;
  logic [BEAT_ADDR_W-1:0] grant_addr;
  logic [BURST_W-1:0] grant_size;

  // Address channel and tags
  logic ar_valid;
  logic [AXI_AW-1:0] ar_addr;
  logic [LEN_W-1:0] ar_len;
  tag_t tag_in;
  tag_t head;
  logic tag_ready;
  logic tag_valid;
  logic [TAG_COUNT_W-1:0] tag_count;

  // Data channel
  logic beat;
  logic beat_last;
  logic beat_bad;
  logic beat_drop;
  logic [LEN_W-1:0] beat_count;
  logic [STREAMS-1:0] dropped;
  logic [STREAMS-1:0] push_valid;
  logic [AXI_DW-1:0] push_data;
  logic [STREAMS-1:0] freed;
  logic [STREAMS-1:0][RESERVE_W-1:0] held;

  // Decode the frame's streams and row length
  assign frame_used = {
    cfg.frame.ref_enable, cfg.frame.exposures == 2'd3, cfg.frame.exposures >= 2'd2, 1'b1
  };

  assign frame_beats = ROW_BEATS_W'((cfg.frame.width + DIM_W'(BEAT_PIXELS - 1)) >> LANE_W);

  // Stop and error state of the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
      error_seen <= 1'b0;
    end else if (rd.start) begin
      stopped <= 1'b0;
      error_seen <= 1'b0;
    end else begin
      if (rd.stop) begin
        stopped <= 1'b1;
      end
      if (beat && beat_bad) begin
        error_seen <= 1'b1;
      end
    end
  end

  assign halt = stopped || error_seen || rd.stop;

  // Walk each stream's rows in bursts
  for (genvar s = 0; s < STREAMS; s++) begin : g_walk
    logic [RESERVE_W:0] demand;

    sqb_hdr_dma_walk u_walk (
        .clk        (clk),
        .rst_n      (rst_n),
        .load       (rd.start),
        .load_walk  (frame_used[s]),
        .load_base  (cfg.frame.base[s][AXI_AW-1:BEAT_SHIFT]),
        .load_stride(cfg.frame.stride[s][AXI_AW-1:BEAT_SHIFT]),
        .load_beats (frame_beats),
        .load_rows  (cfg.frame.height),
        .step       (grant[s]),
        .walking    (walking[s]),
        .ready      (sized[s]),
        .addr       (addr[s]),
        .size       (size[s]),
        .row_done   (row_done[s]),
        .last       (last[s])
    );

    // Request only when the buffer has room for every beat of the burst. The check is
    // registered, so a stream waits one cycle after sizing a burst, and a freed beat shows a
    // cycle late, which only delays a request.
    assign demand = {1'b0, reserved[s]} + (RESERVE_W + 1)'(size[s]);
    assign eligible[s] = walking[s] && settled[s] && room[s];

    always_ff @(posedge clk) begin
      room[s] <= (demand <= (RESERVE_W + 1)'(STREAM_BEATS));
    end

    always_ff @(posedge clk) begin
      if (!rst_n || rd.start || grant[s]) begin
        settled[s] <= 1'b0;
      end else begin
        settled[s] <= sized[s];
      end
    end

    // Count beats requested and not yet freed, and beats requested in the frame
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reserved[s] <= '0;
      end else begin
        reserved[s] <= reserved[s] + (grant[s] ? RESERVE_W'(size[s]) : '0) -
            RESERVE_W'(freed[s]) - RESERVE_W'(dropped[s]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || rd.start) begin
        progress[s] <= '0;
      end else if (grant[s]) begin
        progress[s] <= progress[s] + PROGRESS_W'(size[s]);
      end
    end
  end

  // Order the streams by beats requested. The order is registered, so it lags a grant by a
  // cycle, which only matters for a stream that is still sizing its next burst.
  always_ff @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      for (int t = 0; t < STREAMS; t++) begin
        if (s < t) begin
          first[s][t] <= (progress[s] <= progress[t]);
        end else if (s > t) begin
          first[s][t] <= (progress[s] < progress[t]);
        end else begin
          first[s][t] <= 1'b1;
        end
      end
    end
  end

  // Grant the stream furthest behind
  assign issue_open = !ar_valid && tag_ready && !halt;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      grant[s] = issue_open && eligible[s];
      for (int t = 0; t < STREAMS; t++) begin
        if ((t != s) && eligible[t] && !first[s][t]) begin
          grant[s] = 1'b0;
        end
      end
    end
  end

  assign any_grant = |grant;

  always_comb begin
    grant_stream = '0;
    grant_addr   = '0;
    grant_size   = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (grant[s]) begin
        grant_stream = STREAM_W'(s);
        grant_addr   = addr[s];
        grant_size   = size[s];
      end
    end
  end

  // Address channel register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (any_grant) begin
      ar_valid <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (any_grant) begin
      ar_addr <= {grant_addr, BEAT_SHIFT'(0)};
      ar_len  <= LEN_W'(grant_size - 1'b1);
    end
  end

  assign m_axi_araddr = ar_addr;
  assign m_axi_arlen = 8'(ar_len);
  assign m_axi_arvalid = ar_valid;

  // Record each burst's stream and length
  assign tag_in.stream = grant_stream;
  assign tag_in.len = LEN_W'(grant_size - 1'b1);

  sqb_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (any_grant),
      .in_ready (tag_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(beat_last),
      .out_data (head),
      .count    (tag_count)
  );

  // Take every beat; room was reserved when the burst was requested
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      beat_count   <= '0;
    end else begin
      m_axi_rready <= 1'b1;
      if (beat) begin
        beat_count <= beat_last ? '0 : beat_count + 1'b1;
      end
    end
  end

  assign beat = m_axi_rvalid && m_axi_rready && tag_valid;
  assign beat_last = beat && (beat_count == head.len);
  assign beat_bad = m_axi_rresp[1];
  assign beat_drop = halt || beat_bad;

  // Route the beat to its stream a cycle later, or drop it after a stop or an error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        push_valid[s] <= beat && !beat_drop && (head.stream == STREAM_W'(s));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      push_data <= m_axi_rdata;
    end
  end

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      dropped[s] = beat && beat_drop && (head.stream == STREAM_W'(s));
    end
  end

  // Report the first error of the frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.error <= 1'b0;
    end else begin
      rd.error <= beat && beat_bad && !error_seen;
    end
  end

  always_ff @(posedge clk) begin
    if (beat && beat_bad && !error_seen) begin
      rd.error_stream <= stream_e'(3'(head.stream));
      rd.error_resp   <= m_axi_rresp;
    end
  end

  assign rd.idle = !ar_valid && (tag_count == '0) && !(|push_valid);

  // Stream buffers
  sqb_hdr_stream u_stream_e0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rd.start),
      .stop      (rd.stop),
      .width     (cfg.frame.width),
      .beat_valid(push_valid[STREAM_W'(STREAM_E0)]),
      .beat_data (push_data),
      .px        (px_e0),
      .beat_freed(freed[STREAM_W'(STREAM_E0)]),
      .held      (held[STREAM_W'(STREAM_E0)])
  );

  sqb_hdr_stream u_stream_e1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rd.start),
      .stop      (rd.stop),
      .width     (cfg.frame.width),
      .beat_valid(push_valid[STREAM_W'(STREAM_E1)]),
      .beat_data (push_data),
      .px        (px_e1),
      .beat_freed(freed[STREAM_W'(STREAM_E1)]),
      .held      (held[STREAM_W'(STREAM_E1)])
  );

  sqb_hdr_stream u_stream_e2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rd.start),
      .stop      (rd.stop),
      .width     (cfg.frame.width),
      .beat_valid(push_valid[STREAM_W'(STREAM_E2)]),
      .beat_data (push_data),
      .px        (px_e2),
      .beat_freed(freed[STREAM_W'(STREAM_E2)]),
      .held      (held[STREAM_W'(STREAM_E2)])
  );

  sqb_hdr_stream u_stream_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (rd.start),
      .stop      (rd.stop),
      .width     (cfg.frame.width),
      .beat_valid(push_valid[STREAM_W'(STREAM_REF)]),
      .beat_data (push_data),
      .px        (px_ref),
      .beat_freed(freed[STREAM_W'(STREAM_REF)]),
      .held      (held[STREAM_W'(STREAM_REF)])
  );

  // Bursts end on the tag's beat count, the buffer levels feed only the bound checker, and the
  // walk's row flags only the cover points
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{m_axi_rlast, held, row_done, last};
endmodule
