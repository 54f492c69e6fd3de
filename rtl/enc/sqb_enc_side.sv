// Encoder side-information fetch

module sqb_enc_side
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit  frame,
    sqb_enc_fetch_if.fetch fetch,
    sqb_enc_rdreq_if.fetch rd,
    sqb_enc_side_if.fetch  side
);
  localparam int unsigned DEPTH = 64;
  localparam int unsigned FIFO_COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PENDING_W = $clog2(DEPTH + 3 + MAX_BURST + 1);
  localparam int unsigned RECORDS_W = 2 * MB_ADDR_W;
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);

  logic flush_n;
  logic [MB_COL_W:0] mb_cols;
  logic [MB_ROW_W:0] mb_rows;
  logic sizing;
  logic [RECORDS_W-1:0] records;
  logic [RECORDS_W-1:0] beats_left;
  logic [AXI_AW-1:0] addr;
  logic [PAGE_W:0] page_room;
  logic [BURST_W-1:0] burst;
  logic [PENDING_W-1:0] pending;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic room;
  logic issue;
  logic fifo_ready;
  logic unused_fifo;

  logic fifo_valid;
  logic fifo_pop;
  logic [AXI_DW-1:0] fifo_data;
  logic half;
  logic [RECORDS_W-1:0] records_left;
  logic current_full;
  side_rec_t current;
  side_rec_t head;

  // Empty the record FIFO at every frame start, so that a torn-down frame leaves nothing behind
  assign flush_n = rst_n && !frame.start;

  assign mb_cols = (MB_COL_W + 1)'(frame.cfg.width >> 4);
  assign mb_rows = (MB_ROW_W + 1)'((frame.cfg.height + DIM_W'(15)) >> 4);

  // Beats of the frame's records, two records a beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sizing  <= 1'b0;
      records <= '0;
    end else begin
      sizing <= frame.start && frame.cfg.side_enable;
      if (frame.start) begin
        records <= RECORDS_W'(mb_cols) * RECORDS_W'(mb_rows);
      end
    end
  end

  // Bursts of up to 16 beats, cut at 4 KiB pages, issued only with room for every beat
  assign page_room = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(addr[PAGE_W+3:4]);
  assign room = (pending + PENDING_W'(burst)) <= PENDING_W'(DEPTH);

  always_comb begin
    burst = BURST_W'(MAX_BURST);
    if (beats_left < RECORDS_W'(burst)) begin
      burst = BURST_W'(beats_left);
    end
    if ((PAGE_W + 1)'(burst) > page_room) begin
      burst = BURST_W'(page_room);
    end
  end

  assign rd.req_valid = (beats_left != '0) && room && !frame.stop && !sizing;
  assign rd.req_addr = addr;
  assign rd.req_beats = burst;
  assign issue = rd.req_valid && rd.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_left <= '0;
      addr <= '0;
    end else if (frame.start) begin
      beats_left <= '0;
      addr <= frame.cfg.side_base;
    end else if (sizing) begin
      beats_left <= (records + RECORDS_W'(1)) >> 1;
    end else if (frame.stop) begin
      beats_left <= '0;
    end else if (issue) begin
      beats_left <= beats_left - RECORDS_W'(burst);
      addr <= addr + AXI_AW'({burst, 4'd0});
    end
  end

  // Beats requested and not yet popped from the FIFO
  always_ff @(posedge clk) begin
    if (!flush_n) begin
      pending <= '0;
    end else begin
      pending <= pending + (issue ? PENDING_W'(burst) : '0) - PENDING_W'(fifo_pop);
    end
  end

  sqb_ram_fifo #(
      .WIDTH (AXI_DW),
      .DEPTH (DEPTH),
      .BYPASS(1'b1)
  ) u_records (
      .clk      (clk),
      .rst_n    (flush_n),
      .in_valid (rd.rsp_valid),
      .in_ready (fifo_ready),
      .in_data  (rd.rsp_data),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  assign unused_fifo = ^{fifo_ready, fifo_count};

  // Take one record a macroblock: the low half of a beat first
  assign head = half ? fifo_data[AXI_DW-1:AXI_DW/2] : fifo_data[AXI_DW/2-1:0];
  assign fifo_pop = fetch.take && frame.cfg.side_enable && (half || records_left == RECORDS_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half <= 1'b0;
      records_left <= '0;
    end else if (sizing) begin
      half <= 1'b0;
      records_left <= records;
    end else if (fetch.take && frame.cfg.side_enable) begin
      half <= !half;
      records_left <= records_left - RECORDS_W'(1);
    end
  end

  // Record of the macroblock in stage 2, zero without side information
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      current_full <= 1'b0;
      current <= '0;
    end else if (fetch.take) begin
      current_full <= 1'b1;
      current <= frame.cfg.side_enable ? head : '0;
    end else if (side.valid && side.ready) begin
      current_full <= 1'b0;
    end
  end

  assign side.valid = current_full;
  assign side.rec = current;
  assign fetch.present = !current_full && (!frame.cfg.side_enable || fifo_valid) && !sizing;
endmodule
