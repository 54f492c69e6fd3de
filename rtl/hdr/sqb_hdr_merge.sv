// Exposure merge

module sqb_hdr_merge
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_hdr_cfg_if.unit cfg,
    sqb_hdr_curve_if.merge curve,
    sqb_hdr_slot_if.merge slot,
    sqb_hdr_lin_if.merge lin,
    sqb_hdr_count_if.merge count
);
  localparam int unsigned EXPOSURES = 3;
  localparam int unsigned E0 = 0;
  localparam int unsigned E1 = 1;
  localparam int unsigned E2 = 2;
  localparam int unsigned STAGE_LATENCY = 8;
  localparam int unsigned LATENCY = 1 + 2 * STAGE_LATENCY;

  cfa_e frame_cfa;
  logic [1:0] frame_exposures;
  logic [1:0][RATIO_W-1:0] frame_ratio;
  logic [3:0][PIX_W-1:0] frame_black;
  logic [PIX_W-1:0] frame_sat_level;
  logic [PIX_W-1:0] frame_dark_level;

  logic live;
  logic [1:0] channel;
  logic [PIX_W-1:0] black;
  logic [PIX_W-1:0] shortest;

  logic level_valid;
  logic [EXPOSURES-1:0][PIX_W-1:0] level;
  logic [EXPOSURES-2:0] saturated;

  logic first_valid;
  logic [LIN_W-1:0] first_merged;
  logic [STAGE_LATENCY-1:0][PIX_W-1:0] level_e1_pipe;
  logic [STAGE_LATENCY-1:0][PIX_W-1:0] level_e2_pipe;
  logic [STAGE_LATENCY-1:0] saturated_e1_pipe;

  pos_t pos_pipe[LATENCY];
  logic [LATENCY-1:0][PIX_W-1:0] reference_pipe;

  // Copy the frame settings
  // The ratios feed the multiplies, so they are taken from local flops and not from frame
  // control's wide fanout. The copy follows cfg.frame one cycle late, which holds because
  // cfg.frame is steady while a frame runs and no slot comes in the cycle of cfg.start.
  always_ff @(posedge clk) begin
    frame_cfa <= cfg.frame.cfa;
    frame_exposures <= cfg.frame.exposures;
    frame_ratio <= cfg.frame.ratio;
    frame_black <= cfg.frame.globals.black;
    frame_sat_level <= cfg.frame.globals.sat_level;
    frame_dark_level <= cfg.frame.globals.dark_level;
  end

  // Select the black level of the pixel's channel
  assign live = slot.valid && !slot.pos.flush;
  assign channel = cfa_channel(frame_cfa, slot.pos.x[0], slot.pos.y[0]);
  assign black = frame_black[channel];

  // Pick the shortest exposure used
  always_comb begin
    case (frame_exposures)
      2'd2: shortest = slot.sample[STREAM_E1];
      2'd3: shortest = slot.sample[STREAM_E2];
      default: shortest = slot.sample[STREAM_E0];
    endcase
  end

  // Subtract black and flag saturation
  // Flush slots carry zero samples, so every later stage returns zero for them.
  always_ff @(posedge clk) begin
    for (int e = 0; e < EXPOSURES; e++) begin
      if (live && slot.sample[e] > black) begin
        level[e] <= slot.sample[e] - black;
      end else begin
        level[e] <= '0;
      end
    end
  end

  // Only the longer exposure of a stage needs its flag
  always_ff @(posedge clk) begin
    for (int e = 0; e < EXPOSURES - 1; e++) begin
      saturated[e] <= live && (slot.sample[e] >= frame_sat_level);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_valid <= 1'b0;
    end else begin
      level_valid <= slot.valid;
    end
  end

  // Count saturated and dark samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count.valid <= 1'b0;
      count.saturated <= 1'b0;
      count.dark <= 1'b0;
    end else begin
      count.valid <= live;
      count.saturated <= live && (slot.sample[STREAM_E0] >= frame_sat_level);
      count.dark <= live && (shortest <= frame_dark_level);
    end
  end

  // Merge E0 with E1
  sqb_hdr_merge_stage u_first (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (frame_exposures >= 2'd2),
      .shorter_ratio   (frame_ratio[0]),
      .longer_ratio    (RATIO_W'(RATIO_ONE)),
      .weight_knots    (curve.weight),
      .ghost_knots     (curve.ghost),
      .in_valid        (level_valid),
      .longer          (LIN_W'(level[E0])),
      .longer_sample   (level[E0]),
      .longer_saturated(saturated[E0]),
      .shorter_sample  (level[E1]),
      .out_valid       (first_valid),
      .merged          (first_merged)
  );

  // Hold E1 and E2 for the second stage
  always_ff @(posedge clk) begin
    level_e1_pipe <= {level_e1_pipe[STAGE_LATENCY-2:0], level[E1]};
    level_e2_pipe <= {level_e2_pipe[STAGE_LATENCY-2:0], level[E2]};
    saturated_e1_pipe <= {saturated_e1_pipe[STAGE_LATENCY-2:0], saturated[E1]};
  end

  // Merge the result with E2
  sqb_hdr_merge_stage u_second (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (frame_exposures == 2'd3),
      .shorter_ratio   (frame_ratio[1]),
      .longer_ratio    (frame_ratio[0]),
      .weight_knots    (curve.weight),
      .ghost_knots     (curve.ghost),
      .in_valid        (first_valid),
      .longer          (first_merged),
      .longer_sample   (level_e1_pipe[STAGE_LATENCY-1]),
      .longer_saturated(saturated_e1_pipe[STAGE_LATENCY-1]),
      .shorter_sample  (level_e2_pipe[STAGE_LATENCY-1]),
      .out_valid       (lin.valid),
      .merged          (lin.linear)
  );

  // Carry position and reference
  always_ff @(posedge clk) begin
    pos_pipe[0] <= slot.pos;
    reference_pipe[0] <= live ? slot.sample[STREAM_REF] : '0;
    for (int s = 1; s < LATENCY; s++) begin
      pos_pipe[s] <= pos_pipe[s-1];
      reference_pipe[s] <= reference_pipe[s-1];
    end
  end

  assign lin.pos = pos_pipe[LATENCY-1];
  assign lin.reference = reference_pipe[LATENCY-1];
endmodule
