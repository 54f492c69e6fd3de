// Encoder write DMA and reconstruction buffer

module sqb_enc_dma_wr
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit frame,
    sqb_enc_rec_if.buffer rec,
    sqb_enc_out_if.dma    out,
    sqb_enc_err_if.dma    err,

    // Write channels of the memory port
    output logic [AXI_AW-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready
);
  localparam int unsigned LUMA_ROWS = 16;
  localparam int unsigned CHROMA_ROWS = 8;
  localparam int unsigned GROUP_ROWS = LUMA_ROWS + CHROMA_ROWS;
  localparam int unsigned SLOT_DEPTH = LUMA_ROWS * GROUP_MBS;
  localparam int unsigned CHROMA_DEPTH = 2 * CHROMA_ROWS * GROUP_MBS;
  localparam int unsigned SEQ_W = MB_ADDR_W;
  localparam int unsigned GROUP_W = MB_COL_W - 2;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(STREAM_BEATS + 1);

  // Burst sources
  localparam logic SOURCE_REC = 1'b0;
  localparam logic SOURCE_OUT = 1'b1;

  typedef struct packed {
    logic source;
    logic [BURST_W-1:0] beats;
  } burst_t;

  logic flush_n;
  logic blocked;
  logic [MB_COL_W:0] mb_cols;
  logic [GROUP_W:0] groups;

  // Groups written by mode decision and drained to memory
  logic [SEQ_W-1:0] fill_seq;
  logic [SEQ_W-1:0] drain_seq;
  logic [SEQ_W-1:0] drained_seq;
  logic group_end;
  logic luma_write;
  logic chroma_write;

  // Row bursts of the group being drained
  logic [GROUP_W-1:0] drain_gx;
  logic [4:0] drain_row;
  logic [2:0] drain_beats;
  logic [AXI_AW-1:0] row_luma;
  logic [AXI_AW-1:0] row_chroma;
  logic [AXI_AW-1:0] luma_addr;
  logic [AXI_AW-1:0] chroma_addr;
  logic drain_last_group;
  logic rec_ready;

  // Stream bursts
  logic [AXI_AW-1:0] out_addr;
  logic [PAGE_W:0] page_room;
  logic [BURST_W-1:0] out_beats;
  logic out_ready;
  logic drain_stream;
  logic [OUT_LEVEL_W-1:0] claimed;
  logic [OUT_LEVEL_W-1:0] available;

  // Address channel and burst order
  logic issue_rec;
  logic issue_out;
  logic prefer_out;
  logic order_ready;
  logic order_valid;
  burst_t order_head;
  logic order_pop;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic response_ready;
  logic response_valid;
  logic response_source;
  logic response_pop;
  logic error_seen;

  // Reconstruction data to the W channel
  logic [4:0] read_row;
  logic [1:0] read_col;
  logic [2:0] read_beats;
  logic read_active;
  logic read_slot;
  logic read_issue;
  logic read_done;
  logic read_q;
  logic read_chroma_q;
  logic read_slot_q;
  logic [1:0][AXI_DW-1:0] luma_rdata;
  logic [AXI_DW-1:0] chroma_rdata;
  logic [2:0] data_pending;
  logic data_valid;
  logic data_pop;
  logic [AXI_DW-1:0] data_head;
  logic data_ready;
  logic [2:0] data_count;
  logic [BURST_W-1:0] w_count;
  logic w_beat;
  logic [AXI_IDW-1:0] unused_bid;
  logic unused_data;
  logic [2:0] order_count;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] response_count;

  // Clear every buffer at a frame start, so that a torn-down frame leaves nothing behind
  assign flush_n = rst_n && !frame.start;

  assign mb_cols = (MB_COL_W + 1)'(frame.cfg.width >> 4);
  assign groups  = (GROUP_W + 1)'((mb_cols + (MB_COL_W + 1)'(3)) >> 2);

  // Issue nothing new after a write error or a teardown until the next frame
  always_ff @(posedge clk) begin
    if (!flush_n) begin
      blocked <= 1'b0;
    end else if (frame.stop || (response_pop && m_axi_bresp[1])) begin
      blocked <= 1'b1;
    end
  end

  // Fill: rows of one macroblock, then its commit; a group ends at its fourth column or the last
  assign group_end = (rec.wr_mx[1:0] == 2'd3) ||
      ((MB_COL_W + 1)'(rec.wr_mx) == mb_cols - (MB_COL_W + 1)'(1));
  // After an error or a teardown the rows are dropped, so that mode decision can finish its
  // macroblock
  assign rec.space = blocked || ((fill_seq - drained_seq) < SEQ_W'(2));
  assign luma_write = rec.wr_valid && !rec.wr_chroma;
  assign chroma_write = rec.wr_valid && rec.wr_chroma;

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      fill_seq <= '0;
    end else if (rec.commit && group_end) begin
      fill_seq <= fill_seq + SEQ_W'(1);
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_luma
    sqb_ram_2p #(
        .DEPTH(SLOT_DEPTH),
        .WIDTH(AXI_DW)
    ) u_luma (
        .clk       (clk),
        .write     (luma_write && (fill_seq[0] == 1'(slot))),
        .write_addr({rec.wr_row, rec.wr_mx[1:0]}),
        .write_data(rec.wr_data),
        .read      (read_issue && (read_row < 5'(LUMA_ROWS)) && (read_slot == 1'(slot))),
        .read_addr ({read_row[3:0], read_col}),
        .read_data (luma_rdata[slot])
    );
  end

  sqb_ram_2p #(
      .DEPTH(CHROMA_DEPTH),
      .WIDTH(AXI_DW)
  ) u_chroma (
      .clk       (clk),
      .write     (chroma_write),
      .write_addr({fill_seq[0], rec.wr_row[2:0], rec.wr_mx[1:0]}),
      .write_data(rec.wr_data),
      .read      (read_issue && (read_row >= 5'(LUMA_ROWS))),
      .read_addr ({read_slot, read_row[2:0], read_col}),
      .read_data (chroma_rdata)
  );

  // Row bursts of complete groups: sixteen luma rows, then eight chroma rows
  assign drain_last_group = ((GROUP_W + 1)'(drain_gx) == groups - (GROUP_W + 1)'(1));
  // Nothing new issues from a teardown's first cycle on, before the blocked flag is set
  assign rec_ready = (drain_seq != fill_seq) && !blocked && !frame.stop;

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      drain_seq <= '0;
      drain_gx <= '0;
      drain_row <= '0;
      drain_beats <= (mb_cols < (MB_COL_W + 1)'(GROUP_MBS)) ? 3'(mb_cols) : 3'(GROUP_MBS);
      row_luma <= frame.cfg.rec_luma;
      row_chroma <= frame.cfg.rec_chroma;
      luma_addr <= frame.cfg.rec_luma;
      chroma_addr <= frame.cfg.rec_chroma;
    end else if (issue_rec) begin
      drain_row <= drain_row + 5'd1;
      if (drain_row < 5'(LUMA_ROWS)) begin
        luma_addr <= luma_addr + frame.cfg.rec_stride;
      end else begin
        chroma_addr <= chroma_addr + frame.cfg.rec_stride;
      end

      // Next group of the row, or the first group of the next row
      if (drain_row == 5'(GROUP_ROWS - 1)) begin
        drain_row <= '0;
        drain_seq <= drain_seq + SEQ_W'(1);
        if (drain_last_group) begin
          drain_gx <= '0;
          row_luma <= row_luma + (frame.cfg.rec_stride << 4);
          row_chroma <= row_chroma + (frame.cfg.rec_stride << 3);
          luma_addr <= row_luma + (frame.cfg.rec_stride << 4);
          chroma_addr <= row_chroma + (frame.cfg.rec_stride << 3);
          drain_beats <= (mb_cols < (MB_COL_W + 1)'(GROUP_MBS)) ? 3'(mb_cols) : 3'(GROUP_MBS);
        end else begin
          drain_gx <= drain_gx + GROUP_W'(1);
          luma_addr <= row_luma + AXI_AW'({drain_gx + GROUP_W'(1), 6'd0});
          chroma_addr <= row_chroma + AXI_AW'({drain_gx + GROUP_W'(1), 6'd0});
          drain_beats <= (mb_cols - (MB_COL_W + 1)'({drain_gx + GROUP_W'(1), 2'd0}) <
              (MB_COL_W + 1)'(GROUP_MBS)) ?
              3'(mb_cols - (MB_COL_W + 1)'({drain_gx + GROUP_W'(1), 2'd0})) : 3'(GROUP_MBS);
        end
      end
    end
  end

  // Stream bursts of up to 16 beats with every beat present, cut at 4 KiB pages
  assign page_room = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(out_addr[PAGE_W+3:4]);

  // Beats in the buffer that no issued burst has claimed yet, a cycle late. A stream burst cannot
  // issue in two cycles running, because the address register is still full in the second, so the
  // late count always includes the previous burst's claim.
  always_ff @(posedge clk) begin
    if (!flush_n) begin
      available <= '0;
    end else begin
      available <= out.level - claimed;
    end
  end

  always_comb begin
    out_beats = BURST_W'(MAX_BURST);
    if ((PAGE_W + 1)'(out_beats) > page_room) begin
      out_beats = BURST_W'(page_room);
    end
    if (out.final_beat && (OUT_LEVEL_W'(out_beats) > available)) begin
      out_beats = BURST_W'(available);
    end
  end

  // After an overflow the stream's bytes below OUT_SIZE still go out, unless a write failed
  assign drain_stream = out.overflow && !error_seen;
  assign out_ready = ((!blocked && !frame.stop) || drain_stream) && (available != '0) &&
      (OUT_LEVEL_W'(out_beats) <= available);

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      claimed <= '0;
    end else begin
      claimed <= claimed + (issue_out ? OUT_LEVEL_W'(out_beats) : '0) -
          OUT_LEVEL_W'(out.beat_valid && out.beat_ready);
    end
  end

  // One address at a time, the stream first when both wait and the last burst was not its own
  assign issue_rec = rec_ready && !read_active && !m_axi_awvalid && order_ready && response_ready &&
      (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING)) && !(out_ready && prefer_out);
  assign issue_out = out_ready && !m_axi_awvalid && order_ready && response_ready &&
      (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING)) && !issue_rec;

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      out_addr   <= frame.cfg.out_base;
      prefer_out <= 1'b0;
    end else begin
      if (issue_out) begin
        out_addr <= out_addr + AXI_AW'({out_beats, 4'd0});
      end
      if (issue_rec || issue_out) begin
        prefer_out <= issue_rec;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
      m_axi_awlen   <= '0;
    end else if (issue_rec) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= (drain_row < 5'(LUMA_ROWS)) ? luma_addr : chroma_addr;
      m_axi_awlen   <= 8'(drain_beats - 3'd1);
    end else if (issue_out) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= out_addr;
      m_axi_awlen   <= 8'(out_beats - BURST_W'(1));
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  // Data order of the issued bursts
  sqb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(4)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_rec || issue_out),
      .in_ready(order_ready),
      .in_data(issue_out ? burst_t
'{source: SOURCE_OUT, beats: out_beats}
      : burst_t
'{source: SOURCE_REC, beats: BURST_W'(drain_beats)}
      ),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .count(order_count)
  );

  // Response order of the issued bursts, for the stream of an error
  sqb_fifo #(
      .WIDTH(1),
      .DEPTH(MAX_OUTSTANDING)
  ) u_responses (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_rec || issue_out),
      .in_ready (response_ready),
      .in_data  (issue_out),
      .out_valid(response_valid),
      .out_ready(response_pop),
      .out_data (response_source),
      .count    (response_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(issue_rec || issue_out) -
          OUTSTANDING_W'(response_pop);
    end
  end

  // Read the reconstruction rows of issued bursts into a small data FIFO ahead of the W channel
  assign read_issue = read_active && (data_count + data_pending < 3'(DATA_DEPTH));
  assign read_done  = read_issue && (read_col == 2'(read_beats - 3'd1));

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      read_active <= 1'b0;
      read_row <= '0;
      read_col <= '0;
      read_beats <= '0;
      read_slot <= 1'b0;
    end else begin
      if (issue_rec) begin
        read_active <= 1'b1;
        read_row <= drain_row;
        read_col <= '0;
        read_beats <= drain_beats;
        read_slot <= drain_seq[0];
      end else if (read_done) begin
        read_active <= 1'b0;
        read_col <= '0;
      end else if (read_issue) begin
        read_col <= read_col + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      data_pending <= '0;
    end else begin
      read_q <= read_issue;
      data_pending <= data_pending + 3'(read_issue) - 3'(read_q);
    end
    read_chroma_q <= (read_row >= 5'(LUMA_ROWS));
    read_slot_q   <= read_slot;
  end

  sqb_fifo #(
      .WIDTH(AXI_DW),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_q),
      .in_ready (data_ready),
      .in_data  (read_chroma_q ? chroma_rdata : luma_rdata[read_slot_q]),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  // Retire a group once all its rows are read, so that its slot can be filled again
  always_ff @(posedge clk) begin
    if (!flush_n) begin
      drained_seq <= '0;
    end else if (read_done && read_row == 5'(GROUP_ROWS - 1)) begin
      drained_seq <= drained_seq + SEQ_W'(1);
    end
  end

  // W channel: the head burst's beats from its source
  assign m_axi_wvalid = order_valid &&
      ((order_head.source == SOURCE_REC) ? data_valid : out.beat_valid);
  assign m_axi_wdata = (order_head.source == SOURCE_REC) ? data_head : out.beat_data;
  assign m_axi_wstrb = (order_head.source == SOURCE_REC) ? '1 : out.beat_strb;
  assign m_axi_wlast = (w_count == order_head.beats - BURST_W'(1));
  assign w_beat = m_axi_wvalid && m_axi_wready;
  assign order_pop = w_beat && m_axi_wlast;
  assign data_pop = w_beat && (order_head.source == SOURCE_REC);
  assign out.beat_ready = order_valid && (order_head.source == SOURCE_OUT) && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_count <= '0;
    end else if (w_beat) begin
      w_count <= m_axi_wlast ? '0 : w_count + BURST_W'(1);
    end
  end

  // Responses
  assign m_axi_bready = rst_n;
  assign response_pop = m_axi_bvalid && m_axi_bready && response_valid;
  assign unused_bid   = m_axi_bid;
  assign unused_data  = ^{data_ready, order_count, response_count};

  always_ff @(posedge clk) begin
    if (!flush_n) begin
      error_seen <= 1'b0;
    end else if (response_pop && m_axi_bresp[1]) begin
      error_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.error  <= 1'b0;
      err.stream <= STREAM_REC;
      err.resp   <= RESP_OKAY;
    end else begin
      err.error <= response_pop && m_axi_bresp[1] && !error_seen;
      if (response_pop && m_axi_bresp[1] && !error_seen) begin
        err.resp   <= m_axi_bresp;
        err.stream <= response_source ? STREAM_OUT : STREAM_REC;
      end
    end
  end

  // Idle once every group is drained or discarded and every burst has its response
  assign err.idle = ((fill_seq == drain_seq) || blocked) && (outstanding == '0) &&
      !m_axi_awvalid && !rec.commit && !rec.wr_valid &&
      !(drain_stream && out.level != '0);
endmodule
