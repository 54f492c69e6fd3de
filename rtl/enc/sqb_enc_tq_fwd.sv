// Forward 4x4 transform core

module sqb_enc_tq_fwd
  import sqb_enc_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input core_mode_e in_mode,
    input logic signed [15:0][FWD_W-1:0] in_data,
    input tag_t in_tag,
    output logic out_valid,
    output logic signed [15:0][FWD_W-1:0] out_data,
    output tag_t out_tag
);
  typedef logic signed [3:0][FWD_W-1:0] vector_t;

  logic row_valid;
  core_mode_e row_mode;
  logic signed [15:0][FWD_W-1:0] row_data;
  tag_t row_tag;
  logic signed [15:0][FWD_W-1:0] row_next;
  logic signed [15:0][FWD_W-1:0] column_next;

  // One 4-point butterfly: the integer transform, the Hadamard or a pass
  function automatic vector_t butterfly(vector_t x, core_mode_e mode);
    logic signed [FWD_W-1:0] sum_outer;
    logic signed [FWD_W-1:0] sum_inner;
    logic signed [FWD_W-1:0] diff_outer;
    logic signed [FWD_W-1:0] diff_inner;
    vector_t y;
    sum_outer = x[0] + x[3];
    sum_inner = x[1] + x[2];
    diff_outer = x[0] - x[3];
    diff_inner = x[1] - x[2];
    y[0] = sum_outer + sum_inner;
    y[2] = sum_outer - sum_inner;
    if (mode == CORE_HADAMARD) begin
      y[1] = diff_outer + diff_inner;
      y[3] = diff_outer - diff_inner;
    end else begin
      y[1] = (diff_outer <<< 1) + diff_inner;
      y[3] = diff_outer - (diff_inner <<< 1);
    end
    if (mode == CORE_BYPASS) y = x;
    return y;
  endfunction

  // Transform rows
  always_comb begin
    for (int row = 0; row < 4; row++) begin
      vector_t line;
      vector_t result;
      for (int column = 0; column < 4; column++) line[column] = in_data[4*row+column];
      result = butterfly(line, in_mode);
      for (int column = 0; column < 4; column++) row_next[4*row+column] = result[column];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    row_mode <= in_mode;
    row_data <= row_next;
    row_tag <= in_tag;
  end

  // Transform columns
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      vector_t line;
      vector_t result;
      for (int row = 0; row < 4; row++) line[row] = row_data[4*row+column];
      result = butterfly(line, row_mode);
      for (int row = 0; row < 4; row++) column_next[4*row+column] = result[row];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= column_next;
    out_tag <= row_tag;
  end
endmodule
