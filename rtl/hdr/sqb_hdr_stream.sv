// Read stream buffer and unpacker

module sqb_hdr_stream
  import sqb_hdr_pkg::*;
#(
    localparam int unsigned HELD_W = $clog2(STREAM_BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Frame start and stop
    input logic start,
    input logic stop,
    input logic [DIM_W-1:0] width,

    // Beats from the read port
    input logic beat_valid,
    input logic [AXI_DW-1:0] beat_data,

    // Pixel head
    sqb_hdr_px_if.stream px,

    // Buffer state
    output logic beat_freed,
    output logic [HELD_W-1:0] held
);
  localparam int unsigned ADDR_W = $clog2(STREAM_BEATS);
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(BEAT_PIXELS);

  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [HELD_W-1:0] stored;
  logic ram_read;
  logic read_pending;
  logic [AXI_DW-1:0] ram_data;
  logic head_ready;
  logic head_valid;
  logic [AXI_DW-1:0] head_data;
  logic [HEAD_W-1:0] head_count;
  logic [HEAD_W:0] head_used;
  logic pop;

  logic [BEAT_PIXELS-1:0][RAW_W-1:0] head_pixels;
  logic [LANE_W-1:0] lane;
  logic [DIM_W-1:0] column;
  logic [DIM_W-1:0] width_last;
  logic [HELD_W-1:0] discard;
  logic discarding;
  logic running;
  logic take;
  logic beat_end;

  // Write beats into the register file
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (beat_valid) begin
        write_addr <= write_addr + 1'b1;
      end
      if (ram_read) begin
        read_addr <= read_addr + 1'b1;
      end
      stored <= stored + HELD_W'(beat_valid) - HELD_W'(ram_read);
      read_pending <= ram_read;
    end
  end

  sqb_ram_2p #(
      .DEPTH(STREAM_BEATS),
      .WIDTH(AXI_DW)
  ) u_ram (
      .clk       (clk),
      .write     (beat_valid),
      .write_addr(write_addr),
      .write_data(beat_data),
      .read      (ram_read),
      .read_addr (read_addr),
      .read_data (ram_data)
  );

  // Read ahead into a two-entry head, counting the read in flight, so a beat can leave every
  // cycle. An entry is read only after the cycle that wrote it, so no read meets its own write.
  assign head_used = {1'b0, head_count} + (HEAD_W + 1)'(read_pending) - (HEAD_W + 1)'(pop);
  assign ram_read  = (stored != '0) && (head_used < (HEAD_W + 1)'(HEAD_DEPTH));

  sqb_fifo #(
      .WIDTH(AXI_DW),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (head_ready),
      .in_data  (ram_data),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_data),
      .count    (head_count)
  );

  // Count beats held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(beat_valid) - HELD_W'(pop);
    end
  end

  assign beat_freed = pop;

  // Present one pixel of the head beat
  assign head_pixels = head_data;
  assign discarding = (discard != '0);
  assign px.valid = head_valid && running && !discarding;
  assign px.data = head_pixels[lane][PIX_W-1:0];
  assign take = px.take && px.valid;
  assign beat_end = (lane == LANE_W'(BEAT_PIXELS - 1)) || (column == width_last);
  assign pop = (discarding && head_valid) || (take && beat_end);

  // Step through the row, and drop the beats left from an earlier frame at start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane <= '0;
      column <= '0;
      discard <= '0;
    end else if (start) begin
      lane <= '0;
      column <= '0;
      discard <= held + HELD_W'(beat_valid) - HELD_W'(pop);
    end else begin
      if (discarding && head_valid) begin
        discard <= discard - 1'b1;
      end
      if (take) begin
        lane   <= beat_end ? '0 : lane + 1'b1;
        column <= (column == width_last) ? '0 : column + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      width_last <= width - 1'b1;
    end
  end

  // Show no pixel between a stop and the next start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (stop) begin
      running <= 1'b0;
    end
  end

  // The head always has room for the read in flight; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_head;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_head = head_ready;
endmodule
