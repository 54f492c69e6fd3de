// Tone curve

module sqb_hdr_tone
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_hdr_curve_if.tone_map curve,
    sqb_hdr_lin_if.tone lin,
    sqb_hdr_tone_if.tone tone
);
  localparam int unsigned INTERP_LATENCY = 4;
  localparam int unsigned LATENCY = 1 + INTERP_LATENCY;
  localparam int unsigned INDEX_W = $clog2(TONE_KNOTS);
  localparam int unsigned FRAC_W = 8;
  localparam int unsigned LEAD_W = $clog2(LIN_W);
  localparam int unsigned SHIFTED_W = FRAC_W + 2;

  logic [LEAD_W-1:0] lead;
  logic [SHIFTED_W-1:0] shifted;
  logic [INDEX_W-1:0] index_next;
  logic [FRAC_W-1:0] fraction_next;
  logic [INDEX_W-1:0] index;
  logic [FRAC_W-1:0] fraction;

  logic [TONE_W-1:0] value;

  logic [LATENCY-1:0] valid_pipe;
  pos_t pos_pipe[LATENCY];
  logic [LATENCY-1:0][PIX_W-1:0] reference_pipe;

  // Find the leading one
  always_comb begin
    lead = '0;
    for (int b = 2; b < LIN_W; b++) begin
      if (lin.linear[b]) begin
        lead = LEAD_W'(b);
      end
    end
  end

  // Align the two segment bits and the fraction below the leading one
  assign shifted = SHIFTED_W'({lin.linear, SHIFTED_W'(0)} >> lead);

  // Form segment index and fraction
  always_comb begin
    if (lin.linear < LIN_W'(4)) begin
      index_next = '0;
      fraction_next = {lin.linear[1:0], 6'd0};
    end else begin
      index_next = {LEAD_W'(lead - LEAD_W'(2)), shifted[FRAC_W+:2]} + INDEX_W'(1);
      fraction_next = shifted[FRAC_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    index <= index_next;
    fraction <= fraction_next;
  end

  sqb_hdr_interp #(
      .KNOTS (TONE_KNOTS),
      .KNOT_W(TONE_W),
      .FRAC_W(FRAC_W)
  ) u_curve (
      .clk     (clk),
      .index   (index),
      .fraction(fraction),
      .knots   (curve.tone),
      .value   (value)
  );

  // Carry valid, position and reference
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], lin.valid};
    end
  end

  always_ff @(posedge clk) begin
    pos_pipe[0] <= lin.pos;
    reference_pipe[0] <= lin.reference;
    for (int s = 1; s < LATENCY; s++) begin
      pos_pipe[s] <= pos_pipe[s-1];
      reference_pipe[s] <= reference_pipe[s-1];
    end
  end

  // Drive zero for flush slots
  assign tone.current = tone.pos.flush ? '0 : value;

  assign tone.valid = valid_pipe[LATENCY-1];
  assign tone.pos = pos_pipe[LATENCY-1];
  assign tone.reference = reference_pipe[LATENCY-1];
endmodule
