// Encoder motion compensation

module sqb_enc_mc
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit frame,
    sqb_enc_mc_if.mc      mc,
    sqb_enc_win_if.mc     win
);
  localparam int unsigned LUMA_REQUESTS = WIN_SAMPLES;
  localparam int unsigned CHROMA_REQUESTS = MB_SIZE / 2 + 1;
  localparam int unsigned TAPS = 6;
  localparam int unsigned COLUMNS = MB_SIZE;
  localparam int unsigned HALF_COLUMNS = MB_SIZE + 1;
  localparam int unsigned PAIRS = MB_SIZE / 2;
  localparam int unsigned B1_W = 15;
  localparam int unsigned J1_W = 21;
  localparam int unsigned PART_W = 10;

  // Row of window samples as it moves down the pipeline
  typedef struct packed {
    logic valid;
    logic chroma;
    logic [4:0] index;
    logic [2:0] frac_x;
    logic [2:0] frac_y;
  } tag_t;

  typedef logic [WIN_SAMPLES-1:0][SAMPLE_W-1:0] samples_t;
  typedef logic signed [COLUMNS-1:0][B1_W-1:0] half_row_t;

  // Request issue
  logic busy;
  logic [4:0] request_index;
  logic [4:0] request_count;
  logic request_chroma;
  logic [2:0] request_frac_x;
  logic [2:0] request_frac_y;
  logic signed [DIM_W:0] request_x;
  logic signed [DIM_W:0] request_y;
  logic [WIN_LATENCY-1:0][$bits(tag_t)-1:0] tag_line;
  tag_t tag_in;

  // Horizontal filter
  tag_t tag_h1;
  tag_t tag_h2;
  samples_t samples_h1;
  samples_t samples_h2;
  logic [COLUMNS-1:0][PART_W-1:0] outer;
  logic [COLUMNS-1:0][PART_W-1:0] inner;
  logic [COLUMNS-1:0][PART_W-1:0] centre;
  half_row_t half_h2;

  // Six rows of samples and horizontal half values
  samples_t [TAPS-1:0] sample_rows;
  half_row_t [TAPS-1:0] half_rows;
  tag_t tag_v1;

  // Vertical filter: pair sums, weighted sums, rounding, then the phase's sample
  logic [HALF_COLUMNS-1:0][PART_W-1:0] v_outer;
  logic [HALF_COLUMNS-1:0][PART_W-1:0] v_inner;
  logic [HALF_COLUMNS-1:0][PART_W-1:0] v_centre;
  logic signed [COLUMNS-1:0][B1_W:0] j_outer;
  logic signed [COLUMNS-1:0][B1_W:0] j_inner;
  logic signed [COLUMNS-1:0][B1_W:0] j_centre;
  logic signed [HALF_COLUMNS-1:0][B1_W-1:0] vertical;
  logic signed [COLUMNS-1:0][J1_W-1:0] centre_sum;
  tag_t tag_v2;
  tag_t tag_v3;
  tag_t tag_v4;
  samples_t [2:1] integer_row;
  samples_t [2:1] below_row;
  half_row_t [2:1] half_row;
  half_row_t [2:1] half_below;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] g_sample;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] h_right;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] m_below;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] b_half;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] s_half;
  logic [HALF_COLUMNS-1:0][SAMPLE_W-1:0] h_half;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] j_half;
  logic [COLUMNS-1:0][SAMPLE_W-1:0] luma_out;
  logic pipe_empty;

  // Chroma
  logic [WIN_SAMPLES-1:0][SAMPLE_W-1:0] chroma_above;
  logic [3:0][6:0] weight;
  logic [3:0][6:0] request_weight;
  logic [PAIRS*2-1:0][3:0][13:0] product;
  tag_t tag_c1;
  logic unused_tag;
  logic [PAIRS*2-1:0][SAMPLE_W-1:0] chroma_out;

  // Clip to a sample
  function automatic logic [SAMPLE_W-1:0] clip_sample(logic signed [J1_W+1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value > 255) begin
      return 8'd255;
    end
    return SAMPLE_W'(value);
  endfunction

  // Six-tap weighted sum of the outer, inner and centre pair sums (1, -5, 20)
  function automatic logic signed [J1_W-1:0] six_tap(logic signed [J1_W-1:0] outer_pair,
                                                     logic signed [J1_W-1:0] inner_pair,
                                                     logic signed [J1_W-1:0] centre_pair);
    return outer_pair - (inner_pair <<< 2) - inner_pair + (centre_pair <<< 4) + (centre_pair <<< 2);
  endfunction

  // Round a filter sum and clip it to a sample
  function automatic logic [SAMPLE_W-1:0] round_clip(logic signed [J1_W-1:0] value, int shift);
    logic signed [J1_W+1:0] rounded;
    rounded = ((J1_W + 2)'(value) + (J1_W + 2)'(1 << (shift - 1))) >>> shift;
    return clip_sample(rounded);
  endfunction

  // Rounded average of two samples
  function automatic logic [SAMPLE_W-1:0] average(logic [SAMPLE_W-1:0] first,
                                                  logic [SAMPLE_W-1:0] second);
    return SAMPLE_W'(({1'b0, first} + {1'b0, second} + 9'd1) >> 1);
  endfunction

  // Accept a command when the previous one has issued its last row; a chroma command also waits
  // for the luma rows to leave the pipeline, so that the two never meet at the output
  always_comb begin
    pipe_empty = !tag_h1.valid && !tag_h2.valid && !tag_v1.valid && !tag_v2.valid &&
        !tag_v3.valid && !tag_v4.valid && !tag_c1.valid;
    for (int stage = 0; stage < WIN_LATENCY; stage++) begin
      if (tag_line[stage][$bits(tag_t)-1]) begin
        pipe_empty = 1'b0;
      end
    end
  end
  assign mc.cmd_ready = !busy && (!mc.cmd_chroma || pipe_empty);

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      busy <= 1'b0;
      request_index <= '0;
      request_count <= '0;
      request_chroma <= 1'b0;
      request_frac_x <= '0;
      request_frac_y <= '0;
      request_x <= '0;
      request_y <= '0;
      request_weight <= '0;
    end else if (mc.cmd_valid && mc.cmd_ready) begin
      busy <= 1'b1;
      request_index <= '0;
      request_chroma <= mc.cmd_chroma;
      if (mc.cmd_chroma) begin
        request_count <= 5'(CHROMA_REQUESTS);
        request_weight[0] <= (7'd8 - 7'(mc.cmd_mv.x[2:0])) * (7'd8 - 7'(mc.cmd_mv.y[2:0]));
        request_weight[1] <= 7'(mc.cmd_mv.x[2:0]) * (7'd8 - 7'(mc.cmd_mv.y[2:0]));
        request_weight[2] <= (7'd8 - 7'(mc.cmd_mv.x[2:0])) * 7'(mc.cmd_mv.y[2:0]);
        request_weight[3] <= 7'(mc.cmd_mv.x[2:0]) * 7'(mc.cmd_mv.y[2:0]);
        request_frac_x <= mc.cmd_mv.x[2:0];
        request_frac_y <= mc.cmd_mv.y[2:0];
        request_x <= $signed((DIM_W + 1)'({mc.cmd_mx, 3'd0})) + (DIM_W + 1)'(mc.cmd_mv.x >>> 3);
        request_y <= $signed((DIM_W + 1)'({mc.cmd_my, 3'd0})) + (DIM_W + 1)'(mc.cmd_mv.y >>> 3);
      end else begin
        request_count <= 5'(LUMA_REQUESTS);
        request_frac_x <= {1'b0, mc.cmd_mv.x[1:0]};
        request_frac_y <= {1'b0, mc.cmd_mv.y[1:0]};
        request_x <= $signed(
            (DIM_W + 1)'({mc.cmd_mx, 4'd0})
        ) + (DIM_W + 1)'(mc.cmd_mv.x >>> 2) - (DIM_W + 1)'(2);
        request_y <= $signed(
            (DIM_W + 1)'({mc.cmd_my, 4'd0})
        ) + (DIM_W + 1)'(mc.cmd_mv.y >>> 2) - (DIM_W + 1)'(2);
      end
    end else if (busy) begin
      request_index <= request_index + 5'd1;
      request_y <= request_y + (DIM_W + 1)'(1);
      if (request_index == request_count - 5'd1) begin
        busy <= 1'b0;
      end
    end
  end

  assign win.req_valid = busy;
  assign win.req_chroma = request_chroma;
  assign win.req_x = request_x;
  assign win.req_y = request_y;

  // Carry each row's tag beside the window's latency
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      tag_line <= '0;
    end else begin
      tag_line <= {
        tag_line[WIN_LATENCY-2:0],
        busy,
        request_chroma,
        request_index,
        request_frac_x,
        request_frac_y
      };
    end
  end

  assign tag_in = tag_t'(tag_line[WIN_LATENCY-1]);

  // Horizontal six-tap filter in two stages: pair sums, then the weighted sum
  always_ff @(posedge clk) begin
    for (int column = 0; column < COLUMNS; column++) begin
      outer[column] <= PART_W'(win.rsp_data[column*SAMPLE_W+:SAMPLE_W]) +
          PART_W'(win.rsp_data[(column+5)*SAMPLE_W+:SAMPLE_W]);
      inner[column] <= PART_W'(win.rsp_data[(column+1)*SAMPLE_W+:SAMPLE_W]) +
          PART_W'(win.rsp_data[(column+4)*SAMPLE_W+:SAMPLE_W]);
      centre[column] <= PART_W'(win.rsp_data[(column+2)*SAMPLE_W+:SAMPLE_W]) +
          PART_W'(win.rsp_data[(column+3)*SAMPLE_W+:SAMPLE_W]);
    end
    samples_h1 <= win.rsp_data;
    samples_h2 <= samples_h1;
    for (int column = 0; column < COLUMNS; column++) begin
      half_h2[column] <=
          B1_W'(six_tap(J1_W'(outer[column]), J1_W'(inner[column]), J1_W'(centre[column])));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      tag_h1 <= '0;
      tag_h2 <= '0;
    end else begin
      tag_h1 <= tag_in;
      tag_h2 <= tag_h1;
    end
  end

  // Keep the last six rows, oldest in entry 0
  always_ff @(posedge clk) begin
    if (tag_h2.valid) begin
      sample_rows <= {samples_h2, sample_rows[TAPS-1:1]};
      half_rows   <= {half_h2, half_rows[TAPS-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      tag_v1 <= '0;
    end else begin
      tag_v1 <= tag_h2;
    end
  end

  // Vertical six-tap filter: pair sums of the integer columns for h and of the half columns for j
  always_ff @(posedge clk) begin
    for (int column = 0; column < HALF_COLUMNS; column++) begin
      v_outer[column]  <= PART_W'(sample_rows[0][column+2]) + PART_W'(sample_rows[5][column+2]);
      v_inner[column]  <= PART_W'(sample_rows[1][column+2]) + PART_W'(sample_rows[4][column+2]);
      v_centre[column] <= PART_W'(sample_rows[2][column+2]) + PART_W'(sample_rows[3][column+2]);
    end
    for (int column = 0; column < COLUMNS; column++) begin
      j_outer[column] <= (B1_W + 1)'($signed(
          half_rows[0][column]
      )) + (B1_W + 1)'($signed(
          half_rows[5][column]
      ));
      j_inner[column] <= (B1_W + 1)'($signed(
          half_rows[1][column]
      )) + (B1_W + 1)'($signed(
          half_rows[4][column]
      ));
      j_centre[column] <= (B1_W + 1)'($signed(
          half_rows[2][column]
      )) + (B1_W + 1)'($signed(
          half_rows[3][column]
      ));
    end
    integer_row[1] <= sample_rows[2];
    below_row[1] <= sample_rows[3];
    half_row[1] <= half_rows[2];
    half_below[1] <= half_rows[3];
  end

  // Weighted sums
  always_ff @(posedge clk) begin
    for (int column = 0; column < HALF_COLUMNS; column++) begin
      vertical[column] <=
          B1_W'(six_tap(J1_W'(v_outer[column]), J1_W'(v_inner[column]), J1_W'(v_centre[column])));
    end
    for (int column = 0; column < COLUMNS; column++) begin
      centre_sum[column] <= six_tap(
          J1_W'($signed(
              j_outer[column]
          )),
          J1_W'($signed(
              j_inner[column]
          )),
          J1_W'($signed(
              j_centre[column]))
      );
    end
    integer_row[2] <= integer_row[1];
    below_row[2] <= below_row[1];
    half_row[2] <= half_row[1];
    half_below[2] <= half_below[1];
  end

  // Round and clip the half samples
  always_ff @(posedge clk) begin
    for (int column = 0; column < COLUMNS; column++) begin
      g_sample[column] <= integer_row[2][column+2];
      h_right[column]  <= integer_row[2][column+3];
      m_below[column]  <= below_row[2][column+2];
      b_half[column]   <= round_clip(J1_W'($signed(half_row[2][column])), 5);
      s_half[column]   <= round_clip(J1_W'($signed(half_below[2][column])), 5);
      j_half[column]   <= round_clip(centre_sum[column], 10);
    end
    for (int column = 0; column < HALF_COLUMNS; column++) begin
      h_half[column] <= round_clip(J1_W'($signed(vertical[column])), 5);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      tag_v2 <= '0;
      tag_v3 <= '0;
      tag_v4 <= '0;
    end else begin
      tag_v2 <= tag_v1;
      tag_v3 <= tag_v2;
      tag_v4 <= tag_v3;
    end
  end

  // Pick the sample of the phase: integer, half and quarter positions of the standard
  always_comb begin
    for (int column = 0; column < COLUMNS; column++) begin
      case ({
        tag_v4.frac_x[1:0], tag_v4.frac_y[1:0]
      })
        4'b00_00: luma_out[column] = g_sample[column];
        4'b01_00: luma_out[column] = average(g_sample[column], b_half[column]);
        4'b10_00: luma_out[column] = b_half[column];
        4'b11_00: luma_out[column] = average(h_right[column], b_half[column]);
        4'b00_01: luma_out[column] = average(g_sample[column], h_half[column]);
        4'b00_10: luma_out[column] = h_half[column];
        4'b00_11: luma_out[column] = average(m_below[column], h_half[column]);
        4'b01_01: luma_out[column] = average(b_half[column], h_half[column]);
        4'b11_01: luma_out[column] = average(b_half[column], h_half[column+1]);
        4'b01_11: luma_out[column] = average(h_half[column], s_half[column]);
        4'b11_11: luma_out[column] = average(h_half[column+1], s_half[column]);
        4'b10_01: luma_out[column] = average(b_half[column], j_half[column]);
        4'b10_11: luma_out[column] = average(j_half[column], s_half[column]);
        4'b01_10: luma_out[column] = average(h_half[column], j_half[column]);
        4'b11_10: luma_out[column] = average(j_half[column], h_half[column+1]);
        default:  luma_out[column] = j_half[column];
      endcase
    end
  end

  // Chroma: products of the bilinear weights with this row and the one above it
  always_ff @(posedge clk) begin
    if (tag_in.valid && tag_in.chroma) begin
      chroma_above <= win.rsp_data;
    end
    weight <= request_weight;
    for (int sample = 0; sample < PAIRS * 2; sample ++) begin
      product[sample][0] <= 14'(chroma_above[sample] * weight[0]);
      product[sample][1] <= 14'(chroma_above[sample+2] * weight[1]);
      product[sample][2] <= 14'(win.rsp_data[sample*SAMPLE_W+:SAMPLE_W] * weight[2]);
      product[sample][3] <= 14'(win.rsp_data[(sample+2)*SAMPLE_W+:SAMPLE_W] * weight[3]);
    end
  end

  always_comb begin
    for (int sample = 0; sample < PAIRS * 2; sample ++) begin
      chroma_out[sample] = SAMPLE_W'((product[sample][0] + product[sample][1] + product[sample][2] +
                                      product[sample][3] + 14'd32) >> 6);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      tag_c1 <= '0;
    end else begin
      tag_c1 <= tag_in;
    end
  end

  assign unused_tag = ^{tag_c1.frac_x, tag_c1.frac_y, tag_v4.frac_x[2], tag_v4.frac_y[2]};

  // Predictions: luma rows once six rows are in, chroma rows once two are in
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      mc.pred_valid <= 1'b0;
      mc.pred_row   <= '0;
      mc.pred_last  <= 1'b0;
      mc.pred_data  <= '0;
    end else begin
      mc.pred_valid <= 1'b0;
      mc.pred_last  <= 1'b0;
      if (tag_v4.valid && !tag_v4.chroma && tag_v4.index >= 5'(TAPS - 1)) begin
        mc.pred_valid <= 1'b1;
        mc.pred_row   <= 4'(tag_v4.index - 5'(TAPS - 1));
        mc.pred_last  <= (tag_v4.index == 5'(LUMA_REQUESTS - 1));
        mc.pred_data  <= luma_out;
      end else if (tag_c1.valid && tag_c1.chroma && tag_c1.index != '0) begin
        mc.pred_valid <= 1'b1;
        mc.pred_row   <= 4'(tag_c1.index - 5'd1);
        mc.pred_last  <= (tag_c1.index == 5'(CHROMA_REQUESTS - 1));
        mc.pred_data  <= chroma_out;
      end
    end
  end
endmodule
