// Candidate emitter

module sqb_cand
  import sqb_pkg::*;
#(
    localparam int unsigned SCORE_LANES = (LANES < 16) ? LANES : 16,
    localparam int unsigned SCORE_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic job_start,
    input logic frame_start,
    input logic [31:0] cand_base,
    input logic [7:0] scale,
    input logic cand_restore,
    input logic frame_close,
    input logic [7:0] cout,
    input logic in_valid,
    output logic in_ready,
    input logic [DIM_W-1:0] in_x,
    input logic [DIM_W-1:0] in_y,
    input logic [SCORE_LANES*SCORE_W-1:0] in_scores,
    sqb_dma_wr_if.client cand_wr,
    output logic [10:0] count,
    output logic trunc,
    output logic frame_open,
    output logic busy
);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = 2 * DIM_W + SCORE_LANES * SCORE_W;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RECORD_WORDS = CAND_BYTES / 4;
  localparam int unsigned SCORE_WORDS = 8;
  localparam int unsigned PENDING_W = 8;
  localparam int unsigned WR_BEATS = 4;

  typedef struct packed {
    logic [DIM_W-1:0] x;
    logic [DIM_W-1:0] y;
    logic [SCORE_LANES*SCORE_W-1:0] scores;
  } cand_entry_t;

  cand_entry_t in_entry;
  cand_entry_t head;
  logic head_valid;
  logic head_pop;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  logic [31:0] address;
  logic [10:0] saved_count;
  logic [31:0] saved_address;
  logic saved_trunc;
  logic at_cap;
  logic take;
  logic drop;
  logic request_free;

  logic request_valid;
  logic [AXI_AW-1:0] request_address;
  logic [WR_BEATS-1:0][AXI_DW-1:0] request_data;
  logic [RECORD_WORDS-1:0][31:0] record;
  logic [SCORE_WORDS*32-1:0] score_words;
  logic [PENDING_W-1:0] pending;

  assign in_entry.x = in_x;
  assign in_entry.y = in_y;
  assign in_entry.scores = in_scores;

  sqb_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n && !flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (queue_count)
  );

  // Write while under the cap, else drop and flag
  assign at_cap = (count == 11'(CAND_CAP));
  assign request_free = !request_valid || cand_wr.req_ready;
  assign take = head_valid && request_free && frame_open && !at_cap;
  assign drop = head_valid && (!frame_open || at_cap);
  assign head_pop = take || drop;

  // Build the record
  assign score_words = (SCORE_WORDS * 32)'(head.scores);

  always_comb begin
    record = '0;
    record[0] = {5'd0, head.y, 5'd0, head.x};
    record[1] = {16'd0, cout, scale};
    for (int i = 0; i < SCORE_WORDS; i++) begin
      record[2+i] = score_words[32*i+:32];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      request_valid <= 1'b0;
    end else if (request_free) begin
      request_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      request_address <= address;
      for (int b = 0; b < WR_BEATS; b++) begin
        request_data[b] <= {record[4*b+3], record[4*b+2], record[4*b+1], record[4*b]};
      end
    end
  end

  assign cand_wr.req_valid = request_valid;
  assign cand_wr.req_addr  = request_address;
  assign cand_wr.req_beats = 3'(WR_BEATS);
  assign cand_wr.req_data  = request_data;
  assign cand_wr.req_strb  = '1;

  // Frame count, address and flag, saved at job start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      address <= '0;
      trunc <= 1'b0;
      frame_open <= 1'b0;
      saved_count <= '0;
      saved_address <= '0;
      saved_trunc <= 1'b0;
    end else if (cand_restore) begin
      count   <= saved_count;
      address <= saved_address;
      trunc   <= saved_trunc;
    end else if (job_start) begin
      if (frame_start) begin
        count <= '0;
        address <= cand_base;
        trunc <= 1'b0;
        frame_open <= 1'b1;
        saved_count <= '0;
        saved_address <= cand_base;
        saved_trunc <= 1'b0;
      end else begin
        saved_count   <= count;
        saved_address <= address;
        saved_trunc   <= trunc;
      end
    end else begin
      if (frame_close) begin
        frame_open <= 1'b0;
      end
      if (take) begin
        count   <= count + 1'b1;
        address <= address + 32'(CAND_BYTES);
      end
      if (drop && frame_open) begin
        trunc <= 1'b1;
      end
    end
  end

  // Count writes awaiting their response; a flush voids those the DMA drops unanswered
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pending <= '0;
    end else begin
      pending <= pending + PENDING_W'(cand_wr.req_valid && cand_wr.req_ready) -
          PENDING_W'(cand_wr.done);
    end
  end

  assign busy = (queue_count != '0) || request_valid || (pending != '0);
endmodule
