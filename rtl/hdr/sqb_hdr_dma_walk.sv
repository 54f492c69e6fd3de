// HDR DMA row walk

module sqb_hdr_dma_walk
  import sqb_hdr_pkg::*;
#(
    localparam int unsigned BEAT_ADDR_W = AXI_AW - $clog2(BEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // Walk to start
    input logic load,
    input logic load_walk,
    input logic [BEAT_ADDR_W-1:0] load_base,
    input logic [BEAT_ADDR_W-1:0] load_stride,
    input logic [ROW_BEATS_W-1:0] load_beats,
    input logic [DIM_W-1:0] load_rows,

    // Burst taken
    input logic step,

    // Next burst
    output logic walking,
    output logic ready,
    output logic [BEAT_ADDR_W-1:0] addr,
    output logic [BURST_W-1:0] size,
    output logic row_done,
    output logic last
);
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);

  logic [BEAT_ADDR_W-1:0] row_addr;
  logic [BEAT_ADDR_W-1:0] stride;
  logic [BEAT_ADDR_W-1:0] next_row;
  logic [ROW_BEATS_W-1:0] row_beats;
  logic [ROW_BEATS_W-1:0] left;
  logic [DIM_W-1:0] rows_left;
  logic [PAGE_W:0] page_left;
  logic [BURST_W-1:0] cap;

  // Size the next burst in the cycle after each load or step, from flops
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(addr[PAGE_W-1:0]);
  assign cap = (page_left < (PAGE_W + 1)'(MAX_BURST)) ? BURST_W'(page_left) : BURST_W'(MAX_BURST);
  assign row_done = (ROW_BEATS_W'(size) == left);
  assign last = row_done && (rows_left == DIM_W'(1));
  assign next_row = row_addr + stride;

  always_ff @(posedge clk) begin
    if (!ready) begin
      size <= (left < ROW_BEATS_W'(cap)) ? BURST_W'(left) : cap;
    end
  end

  // Track the walk and the size's validity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking <= 1'b0;
      ready   <= 1'b0;
    end else if (load) begin
      walking <= load_walk;
      ready   <= 1'b0;
    end else if (step) begin
      ready <= 1'b0;
      if (last) begin
        walking <= 1'b0;
      end
    end else begin
      ready <= walking;
    end
  end

  // Advance through the row, then to the next row
  always_ff @(posedge clk) begin
    if (load) begin
      addr <= load_base;
      row_addr <= load_base;
      stride <= load_stride;
      row_beats <= load_beats;
      left <= load_beats;
      rows_left <= load_rows;
    end else if (step) begin
      if (row_done) begin
        addr <= next_row;
        row_addr <= next_row;
        left <= row_beats;
        rows_left <= rows_left - 1'b1;
      end else begin
        addr <= addr + BEAT_ADDR_W'(size);
        left <= left - ROW_BEATS_W'(size);
      end
    end
  end
endmodule
