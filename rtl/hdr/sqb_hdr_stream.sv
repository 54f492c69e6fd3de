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
  localparam int unsigned LANE_W = $clog2(BEAT_PIXELS);

  logic buffer_ready;
  logic head_valid;
  logic [AXI_DW-1:0] head_data;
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

  // Buffer beats in the RAM FIFO. Its reads are decided from registered counts, so the pixel
  // take stays off the RAM enable, and its head keeps up with a beat every cycle.
  sqb_ram_fifo #(
      .WIDTH (AXI_DW),
      .DEPTH (STREAM_BEATS),
      .BYPASS(1'b1)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (buffer_ready),
      .in_data  (beat_data),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head_data),
      .count    (held)
  );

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

  // The read side reserves room for every beat it requests; the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_ready = buffer_ready;
endmodule
