// Plane-mode bit slicer

module sqb_plane_gather
  import sqb_pkg::*;
#(
    parameter int unsigned WIN_BUFFERS = 3,
    localparam int unsigned KERNEL_MAX = 5,
    localparam int unsigned TAPS_MAX = KERNEL_MAX * KERNEL_MAX,
    localparam int unsigned WIN_COLS = 2 * (SEGS - 1) + KERNEL_MAX,
    localparam int unsigned BUF_W = $clog2(WIN_BUFFERS),
    localparam int unsigned HELD_W = $clog2(WIN_BUFFERS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic issue_valid,
    input issue_t issue_cmd,
    input logic row_valid,
    input logic [BUF_W-1:0] row_buffer,
    input logic [2:0] row_dy,
    input logic [WIN_COLS-1:0][7:0] row_bytes,
    input logic tile_done,
    output logic release_buffer,
    output logic busy,
    output logic out_valid,
    output issue_t out_cmd,
    output logic [SEGS-1:0][WORD_BITS-1:0] out_segments,
    output logic [SEGS-1:0][SEG_CNT_W-1:0] out_ones
);
  localparam int unsigned READ_STAGE = 5;

  logic [WIN_BUFFERS-1:0][KERNEL_MAX-1:0][WIN_COLS-1:0][7:0] window;
  logic [BUF_W-1:0] read_buffer;
  logic [HELD_W-1:0] ready_count;
  logic plane_mode;

  // Delay line from issue to the buffer read
  logic [READ_STAGE-1:0] stage_valid;
  issue_t [READ_STAGE-1:0] stage_cmd;

  // Plane bits of the window
  logic s6_valid;
  issue_t s6_cmd;
  logic [KERNEL_MAX-1:0][WIN_COLS-1:0] s6_bits;

  // Segments
  logic s7_valid;
  issue_t s7_cmd;
  logic [SEGS-1:0][TAPS_MAX-1:0] s7_taps;
  logic [SEGS-1:0][TAPS_MAX-1:0] routed;
  logic [SEGS-1:0] pixel_in;

  logic read_valid;
  issue_t read_cmd;
  logic [KERNEL_MAX-1:0][WIN_COLS-1:0][7:0] read_window;

  assign plane_mode = (cfg.mode == MODE_PLANE);
  assign read_valid = stage_valid[READ_STAGE-1];
  assign read_cmd   = stage_cmd[READ_STAGE-1];

  // Store window rows from the fetch
  always_ff @(posedge clk) begin
    for (int b = 0; b < WIN_BUFFERS; b++) begin
      for (int r = 0; r < KERNEL_MAX; r++) begin
        if (row_valid && row_buffer == BUF_W'(b) && row_dy == 3'(r)) begin
          window[b][r] <= row_bytes;
        end
      end
    end
  end

  // Delay the command to the read stage
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[READ_STAGE-2:0], issue_valid && plane_mode};
    end
  end

  always_ff @(posedge clk) begin
    stage_cmd <= {stage_cmd[READ_STAGE-2:0], issue_cmd};
  end

  // Track complete windows and free each after its last plane
  assign release_buffer = read_valid && read_cmd.last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      read_buffer <= '0;
      ready_count <= '0;
    end else begin
      ready_count <= ready_count + HELD_W'(tile_done) - HELD_W'(release_buffer);
      if (release_buffer) begin
        read_buffer <= (read_buffer == BUF_W'(WIN_BUFFERS - 1)) ? '0 : read_buffer + 1'b1;
      end
    end
  end

  // Slice one bit plane out of the window
  always_comb begin
    read_window = '0;
    for (int b = 0; b < WIN_BUFFERS; b++) begin
      if (read_buffer == BUF_W'(b)) begin
        read_window = window[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    s6_cmd <= read_cmd;
    for (int r = 0; r < KERNEL_MAX; r++) begin
      for (int c = 0; c < WIN_COLS; c++) begin
        s6_bits[r][c] <= read_window[r][c][read_cmd.chunk[2:0]];
      end
    end
  end

  // Route taps to segments for the kernel and stride
  always_comb begin
    routed = '0;
    for (int i = 0; i < SEGS; i++) begin
      for (int y = 0; y < KERNEL_MAX; y++) begin
        for (int x = 0; x < KERNEL_MAX; x++) begin
          if (cfg.k == 3'd5) begin
            routed[i][y*5+x] = (cfg.s == 2'd2) ? s6_bits[y][2*i+x] : s6_bits[y][i+x];
          end else if (y < 3 && x < 3) begin
            routed[i][y*3+x] = (cfg.s == 2'd2) ? s6_bits[y][2*i+x] : s6_bits[y][i+x];
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SEGS; i++) begin
      pixel_in[i] = (s6_cmd.ox + DIM_W'(i)) < cfg.conv_w;
    end
  end

  always_ff @(posedge clk) begin
    s7_cmd <= s6_cmd;
    for (int i = 0; i < SEGS; i++) begin
      s7_taps[i] <= pixel_in[i] ? routed[i] : '0;
    end
  end

  // Count set bits per segment
  always_ff @(posedge clk) begin
    out_cmd <= s7_cmd;
    for (int i = 0; i < SEGS; i++) begin
      out_segments[i] <= WORD_BITS'(s7_taps[i]);
      out_ones[i] <= SEG_CNT_W'($countones(s7_taps[i]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s6_valid  <= 1'b0;
      s7_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s6_valid  <= read_valid;
      s7_valid  <= s6_valid;
      out_valid <= s7_valid;
    end
  end

  assign busy = (stage_valid != '0) || s6_valid || s7_valid;
endmodule
