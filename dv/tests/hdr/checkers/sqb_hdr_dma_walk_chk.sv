// HDR DMA row walk checker

module sqb_hdr_dma_walk_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned BEAT_ADDR_W = AXI_AW - $clog2(BEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,

    // Walk to start and burst taken
    input logic load,
    input logic load_walk,
    input logic [BEAT_ADDR_W-1:0] load_base,
    input logic [ROW_BEATS_W-1:0] load_beats,
    input logic [DIM_W-1:0] load_rows,
    input logic step,

    // Walk state
    input logic walking,
    input logic ready,
    input logic [BEAT_ADDR_W-1:0] addr,
    input logic [BEAT_ADDR_W-1:0] row_addr,
    input logic [BEAT_ADDR_W-1:0] stride,
    input logic [ROW_BEATS_W-1:0] row_beats,
    input logic [ROW_BEATS_W-1:0] left,
    input logic [DIM_W-1:0] rows_left,
    input logic [BURST_W-1:0] size,
    input logic row_done,
    input logic last
);
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned SENT_W = ROW_BEATS_W + 1;

  logic [SENT_W-1:0] row_sent;
  logic [DIM_W-1:0] rows_done;
  logic [DIM_W-1:0] rows_loaded;
  logic [BEAT_ADDR_W-1:0] walk_base;
  logic [PAGE_W+1:0] page_end;
  logic stepped;
  logic [BEAT_ADDR_W-1:0] next_addr;
  logic [BEAT_ADDR_W-1:0] next_row_addr;

  // Count the beats taken in the row and the rows finished since the load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_sent  <= '0;
      rows_done <= '0;
    end else if (load) begin
      row_sent  <= '0;
      rows_done <= '0;
    end else if (step) begin
      row_sent  <= row_done ? '0 : row_sent + SENT_W'(size);
      rows_done <= rows_done + DIM_W'(row_done);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      rows_loaded <= load_rows;
      walk_base   <= load_base;
    end
  end

  // Record where each step must leave the walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepped <= 1'b0;
    end else begin
      stepped <= step && !load;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      next_addr <= row_done ? row_addr + stride : addr + BEAT_ADDR_W'(size);
      next_row_addr <= row_done ? row_addr + stride : row_addr;
    end
  end

  assign page_end = (PAGE_W + 2)'(addr[PAGE_W-1:0]) + (PAGE_W + 2)'(size);

  // A loaded walk has rows of beats to take
  a_load_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && load_walk |-> (load_rows != '0) && (load_beats != '0));

  // A step takes a sized burst of the walk
  a_step_ready :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> walking && ready);

  // The burst is 1 to 16 beats, inside the row and the 4 KiB page
  a_size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking && ready |-> (size != '0) && (size <= BURST_W'(MAX_BURST)));

  a_size_in_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking && ready |-> ROW_BEATS_W'(size) <= left);

  a_size_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking && ready |-> page_end <= (PAGE_W + 2)'(PAGE_BEATS));

  // A burst is cut short only by the row end or the page end
  a_size_longest :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking && ready && (size != BURST_W'(MAX_BURST)) |->
      row_done || (page_end == (PAGE_W + 2)'(PAGE_BEATS)));

  // Rows and beats stay inside the loaded walk
  a_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> (left != '0) && (left <= row_beats) && (rows_left != '0) &&
      (SENT_W'(left) + row_sent == SENT_W'(row_beats)));

  a_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> rows_done + rows_left == rows_loaded);

  // Bursts of a row follow each other, and rows lie one stride apart
  a_next_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      stepped && walking |-> (addr == next_addr) && (row_addr == next_row_addr));

  a_row_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking |-> row_addr == walk_base + BEAT_ADDR_W'(rows_done) * stride);

  // The walk ends with the last burst of the last row
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) step && !load && !last |=> walking);

  a_end :
  assert property (@(posedge clk) disable iff (!rst_n) step && !load && last |=> !walking);

  c_page_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      step && !row_done && (size != BURST_W'(MAX_BURST)));
endmodule
