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

  logic live;
  logic [1:0] channel;
  logic [PIX_W-1:0] black;
  logic [PIX_W-1:0] shortest;

  logic first_enable;
  logic second_enable;
  logic [RATIO_W-1:0] e1_ratio;
  logic [RATIO_W-1:0] e2_ratio;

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

  // Copy the frame's ratios and stage enables
  // The frame settings change only between frames, while the pipeline is empty, so the copy is
  // current for every slot, and the multipliers start from registers instead of the config port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_enable <= 1'b0;
      second_enable <= 1'b0;
      e1_ratio <= RATIO_W'(RATIO_ONE);
      e2_ratio <= RATIO_W'(RATIO_ONE);
    end else begin
      first_enable <= cfg.frame.exposures >= 2'd2;
      second_enable <= cfg.frame.exposures == 2'd3;
      e1_ratio <= cfg.frame.ratio[0];
      e2_ratio <= cfg.frame.ratio[1];
    end
  end

  // Select the black level of the pixel's channel
  assign live = slot.valid && !slot.pos.flush;
  assign channel = cfa_channel(cfg.frame.cfa, slot.pos.x[0], slot.pos.y[0]);
  assign black = cfg.frame.globals.black[channel];

  // Pick the shortest exposure used
  always_comb begin
    case (cfg.frame.exposures)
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
      saturated[e] <= live && (slot.sample[e] >= cfg.frame.globals.sat_level);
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
      count.saturated <= live && (slot.sample[STREAM_E0] >= cfg.frame.globals.sat_level);
      count.dark <= live && (shortest <= cfg.frame.globals.dark_level);
    end
  end

  // Merge E0 with E1
  sqb_hdr_merge_stage u_first (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (first_enable),
      .shorter_ratio   (e1_ratio),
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
      .enable          (second_enable),
      .shorter_ratio   (e2_ratio),
      .longer_ratio    (e1_ratio),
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
