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
  logic [HELD_W-1:0] discard_next;
  logic discarding;
  logic running;
  logic running_next;
  logic showing;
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

  // Refill the two-entry head from registers only, so the pixel take stays off the RAM enable.
  // A beat holds at least two pixels of a row, so it leaves at most every other cycle, and two
  // entries keep up with that. An entry is read only after the cycle that wrote it.
  assign head_used = {1'b0, head_count} + (HEAD_W + 1)'(read_pending);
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
  assign px.valid = head_valid && showing;
  assign px.data = head_pixels[lane][PIX_W-1:0];
  assign take = px.take && px.valid;
  assign beat_end = (lane == LANE_W'(BEAT_PIXELS - 1)) || (column == width_last);
  assign pop = (discarding && head_valid) || (take && beat_end);

  // Drop the beats left from an earlier frame at start. No pixel is taken in the start cycle,
  // so only a dropped beat can leave then.
  always_comb begin
    discard_next = discard;
    if (start) begin
      discard_next = held + HELD_W'(beat_valid) - HELD_W'(discarding && head_valid);
    end else if (discarding && head_valid) begin
      discard_next = discard - 1'b1;
    end
  end

  assign running_next = start || (running && !stop);

  // Show pixels from the cycle after start until a stop, once the old beats are gone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard <= '0;
      running <= 1'b0;
      showing <= 1'b0;
    end else begin
      discard <= discard_next;
      running <= running_next;
      showing <= running_next && (discard_next == '0);
    end
  end

  // Step through the row
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      lane   <= '0;
      column <= '0;
    end else if (take) begin
      lane   <= beat_end ? '0 : lane + 1'b1;
      column <= (column == width_last) ? '0 : column + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      width_last <= width - 1'b1;
    end
  end

  // The head always has room for the read in flight; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_head;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_head = head_ready;
endmodule
