// Frame statistics

module sqb_hdr_stats
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_hdr_cfg_if.unit cfg,
    sqb_hdr_count_if.stats count,
    sqb_hdr_out_if.sink out,
    sqb_hdr_stats_if.stats stats
);
  localparam int unsigned BIN_W = $clog2(HIST_BINS);
  localparam int unsigned BEAT_W = $clog2(STATS_BEATS);
  localparam int unsigned BINS_PER_BEAT = AXI_DW / COUNT_W;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(STATS_BEATS - 1);

  typedef enum logic [1:0] {
    STATS_GATHER,
    STATS_LOAD,
    STATS_SEND
  } state_e;

  state_e state;

  logic bin_valid;
  logic bin_last;
  logic [BIN_W-1:0] bin;
  logic update_valid;
  logic update_last;
  logic [BIN_W-1:0] update_bin;
  logic [COUNT_W-1:0] update_value;
  logic [COUNT_W-1:0] update_next;
  logic forward;

  logic [HIST_BINS-1:0][COUNT_W-1:0] histogram;
  logic [COUNT_W-1:0] saturated_count;
  logic [COUNT_W-1:0] dark_count;
  logic [COUNT_W-1:0] pixel_count;

  logic [2**BEAT_W-1:0][AXI_DW-1:0] record;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] beat_next;

  // Take the bin and spot the frame's last pixel
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      bin_valid <= 1'b0;
      bin_last  <= 1'b0;
    end else begin
      bin_valid <= out.valid;
      bin_last <= out.valid && (DIM_W'(out.pos.x) == cfg.frame.width - DIM_W'(1)) &&
          (DIM_W'(out.pos.y) == cfg.frame.height - DIM_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    bin <= out.pixel[PIX_W-1-:BIN_W];
  end

  // Read the bin's count
  // A pixel in the same bin as the one being written takes the written count, because the
  // histogram still holds the old one.
  assign update_next = update_value + COUNT_W'(1);
  assign forward = update_valid && (update_bin == bin);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      update_valid <= 1'b0;
      update_last  <= 1'b0;
    end else begin
      update_valid <= bin_valid;
      update_last  <= bin_valid && bin_last;
    end
  end

  always_ff @(posedge clk) begin
    update_bin   <= bin;
    update_value <= forward ? update_next : histogram[bin];
  end

  // Write the incremented count
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      histogram   <= '0;
      pixel_count <= '0;
    end else if (update_valid) begin
      histogram[update_bin] <= update_next;
      pixel_count <= pixel_count + COUNT_W'(1);
    end
  end

  // Count saturated and dark samples
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      saturated_count <= '0;
      dark_count <= '0;
    end else if (count.valid) begin
      saturated_count <= saturated_count + COUNT_W'(count.saturated);
      dark_count <= dark_count + COUNT_W'(count.dark);
    end
  end

  // Lay out the record beats
  for (genvar k = 0; k < STATS_BEATS - 1; k++) begin : g_bins
    assign record[k] = histogram[BINS_PER_BEAT*k+:BINS_PER_BEAT];
  end

  assign record[STATS_BEATS-1] = {
    pixel_count, dark_count, saturated_count, COUNT_W'(cfg.frame.frame_id)
  };

  // Fill the unused beat numbers, so every beat index reads a defined value
  for (genvar k = STATS_BEATS; k < 2 ** BEAT_W; k++) begin : g_spare
    assign record[k] = '0;
  end

  // Present the record after the last pixel is written
  // A new frame start drops a record that was not taken.
  assign beat_next = beat + BEAT_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      state <= STATS_GATHER;
    end else begin
      case (state)
        STATS_GATHER: begin
          if (update_last) begin
            state <= STATS_LOAD;
          end
        end
        STATS_LOAD: state <= STATS_SEND;
        STATS_SEND: begin
          if (stats.ready && beat == LAST_BEAT) begin
            state <= STATS_GATHER;
          end
        end
        default: state <= STATS_GATHER;
      endcase
    end
  end

  // Step the beats in one branch for the load and the send. Branches on states that never meet
  // leave an x in the equivalence reference for the case of neither.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      stats.valid <= 1'b0;
      stats.last <= 1'b0;
      beat <= '0;
    end else if (state == STATS_LOAD || (state == STATS_SEND && stats.ready)) begin
      stats.valid <= (state == STATS_LOAD) || (beat != LAST_BEAT);
      stats.last <= (state == STATS_SEND) && (beat != LAST_BEAT) && (beat_next == LAST_BEAT);
      beat <= (state == STATS_LOAD) ? '0 : ((beat == LAST_BEAT) ? beat : beat_next);
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATS_LOAD || (state == STATS_SEND && stats.ready && beat != LAST_BEAT)) begin
      stats.data <= (state == STATS_LOAD) ? record[0] : record[beat_next];
    end
  end
endmodule
