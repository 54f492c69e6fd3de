// Inverse 4x4 transform core

module sqb_enc_tq_inv
  import sqb_enc_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input core_mode_e in_mode,
    input logic signed [15:0][INV_W-1:0] in_data,
    input tag_t in_tag,
    output logic out_valid,
    output logic signed [15:0][INV_W-1:0] out_data,
    output tag_t out_tag
);
  typedef logic signed [3:0][INV_W-1:0] vector_t;

  logic deq_valid;
  core_mode_e deq_mode;
  logic signed [15:0][INV_W-1:0] deq_data;
  tag_t deq_tag;

  logic row_valid;
  core_mode_e row_mode;
  logic signed [15:0][INV_W-1:0] row_data;
  tag_t row_tag;

  logic signed [15:0][INV_W-1:0] row_next;
  logic signed [15:0][INV_W-1:0] column_next;

  // One inverse 4-point butterfly: the integer transform, the Hadamard or a pass
  function automatic vector_t butterfly(vector_t d, core_mode_e mode);
    logic signed [INV_W-1:0] even_sum;
    logic signed [INV_W-1:0] even_diff;
    logic signed [INV_W-1:0] odd_low;
    logic signed [INV_W-1:0] odd_high;
    vector_t f;
    even_sum = $signed(d[0]) + $signed(d[2]);
    even_diff = $signed(d[0]) - $signed(d[2]);
    if (mode == CORE_HADAMARD) begin
      odd_low = $signed(d[1]) - $signed(d[3]);
      odd_high = $signed(d[1]) + $signed(d[3]);
    end else begin
      odd_low = ($signed(d[1]) >>> 1) - $signed(d[3]);
      odd_high = $signed(d[1]) + ($signed(d[3]) >>> 1);
    end
    f[0] = even_sum + odd_high;
    f[1] = even_diff + odd_low;
    f[2] = even_diff - odd_low;
    f[3] = even_sum - odd_high;
    if (mode == CORE_BYPASS) f = d;
    return f;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deq_valid <= 1'b0;
      row_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      deq_valid <= in_valid;
      row_valid <= deq_valid;
      out_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    deq_mode <= in_mode;
    deq_data <= in_data;
    deq_tag <= in_tag;
  end

  // Transform rows
  always_comb begin
    for (int row = 0; row < 4; row++) begin
      vector_t line;
      vector_t result;
      for (int column = 0; column < 4; column++) line[column] = deq_data[4*row+column];
      result = butterfly(line, deq_mode);
      for (int column = 0; column < 4; column++) row_next[4*row+column] = result[column];
    end
  end

  always_ff @(posedge clk) begin
    row_mode <= deq_mode;
    row_data <= row_next;
    row_tag <= deq_tag;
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
    out_data <= column_next;
    out_tag <= row_tag;
  end
endmodule
