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
  logic deq_hadamard;
  logic deq_bypass;
  logic signed [15:0][INV_W-1:0] deq_data;
  logic signed [15:0][INV_W-1:0] deq_odd;
  tag_t deq_tag;

  logic row_valid;
  logic row_bypass;
  logic signed [15:0][INV_W-1:0] row_data;
  logic signed [15:0][INV_W-1:0] row_odd;
  tag_t row_tag;

  logic signed [15:0][INV_W-1:0] in_odd;
  logic signed [15:0][INV_W-1:0] row_next;
  logic signed [15:0][INV_W-1:0] row_odd_next;
  logic signed [15:0][INV_W-1:0] column_next;

  // One inverse 4-point butterfly. The odd inputs x1 and x3 come halved for the integer transform
  // and whole for the Hadamard, prepared a stage earlier, so that no mode select sits in front of
  // the adders.
  function automatic vector_t butterfly(vector_t x, logic signed [INV_W-1:0] odd1,
                                        logic signed [INV_W-1:0] odd3);
    logic signed [INV_W-1:0] even_sum;
    logic signed [INV_W-1:0] even_diff;
    logic signed [INV_W-1:0] odd_low;
    logic signed [INV_W-1:0] odd_high;
    vector_t f;
    even_sum = $signed(x[0]) + $signed(x[2]);
    even_diff = $signed(x[0]) - $signed(x[2]);
    odd_low = odd1 - $signed(x[3]);
    odd_high = $signed(x[1]) + odd3;
    f[0] = even_sum + odd_high;
    f[1] = even_diff + odd_low;
    f[2] = even_diff - odd_low;
    f[3] = even_sum - odd_high;
    return f;
  endfunction

  // Halve the odd inputs for the integer transform
  function automatic logic signed [15:0][INV_W-1:0] odd_inputs(logic signed [15:0][INV_W-1:0] data,
                                                               logic hadamard);
    logic signed [15:0][INV_W-1:0] odd;
    for (int position = 0; position < 16; position++) begin
      odd[position] = hadamard ? $signed(data[position]) : ($signed(data[position]) >>> 1);
    end
    return odd;
  endfunction

  assign in_odd = odd_inputs(in_data, in_mode == CORE_HADAMARD);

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
    deq_hadamard <= (in_mode == CORE_HADAMARD);
    deq_bypass <= (in_mode == CORE_BYPASS);
    deq_data <= in_data;
    deq_odd <= in_odd;
    deq_tag <= in_tag;
  end

  // Transform rows
  always_comb begin
    for (int row = 0; row < 4; row++) begin
      vector_t line;
      vector_t result;
      for (int column = 0; column < 4; column++) line[column] = deq_data[4*row+column];
      result = butterfly(line, deq_odd[4*row+1], deq_odd[4*row+3]);
      for (int column = 0; column < 4; column++) begin
        row_next[4*row+column] = deq_bypass ? deq_data[4*row+column] : result[column];
      end
    end
    row_odd_next = odd_inputs(row_next, deq_hadamard);
  end

  always_ff @(posedge clk) begin
    row_bypass <= deq_bypass;
    row_data <= row_next;
    row_odd <= row_odd_next;
    row_tag <= deq_tag;
  end

  // Transform columns
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      vector_t line;
      vector_t result;
      for (int row = 0; row < 4; row++) line[row] = row_data[4*row+column];
      result = butterfly(line, row_odd[4+column], row_odd[12+column]);
      for (int row = 0; row < 4; row++) begin
        column_next[4*row+column] = row_bypass ? row_data[4*row+column] : result[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_data <= column_next;
    out_tag <= row_tag;
  end
endmodule
