// Segmented popcount tree

module sqb_popcount
  import sqb_pkg::*;
#(
    parameter  int unsigned WIDTH    = VEC_BITS,
    parameter  int unsigned TOTAL_W  = $clog2(WIDTH) + 2,
    localparam int unsigned SEG_BITS = 32,
    localparam int unsigned SEG_NUM  = WIDTH / SEG_BITS,
    localparam int unsigned BYTE_NUM = WIDTH / 8
) (
    input logic clk,
    input logic [WIDTH-1:0] bits,
    input logic signed [TOTAL_W-1:0] bias,
    output logic [SEG_NUM-1:0][SEG_CNT_W-1:0] seg_count,
    output logic signed [TOTAL_W-1:0] total
);
  localparam int unsigned BYTE_CNT_W = 4;
  localparam int unsigned BYTES_PER_SEG = SEG_BITS / 8;

  logic [BYTE_NUM-1:0][BYTE_CNT_W-1:0] byte_count;
  logic signed [TOTAL_W-1:0] seg_sum;

  function automatic logic [BYTE_CNT_W-1:0] count_byte(input logic [7:0] value);
    logic [BYTE_CNT_W-1:0] count;
    count = '0;
    for (int b = 0; b < 8; b++) begin
      count = count + BYTE_CNT_W'(value[b]);
    end
    return count;
  endfunction

  // Count bytes
  always_ff @(posedge clk) begin
    for (int i = 0; i < BYTE_NUM; i++) begin
      byte_count[i] <= count_byte(bits[8*i+:8]);
    end
  end

  // Sum bytes into segment counts
  always_ff @(posedge clk) begin
    for (int s = 0; s < SEG_NUM; s++) begin
      logic [SEG_CNT_W-1:0] count;
      count = '0;
      for (int b = 0; b < BYTES_PER_SEG; b++) begin
        count = count + SEG_CNT_W'(byte_count[s*BYTES_PER_SEG+b]);
      end
      seg_count[s] <= count;
    end
  end

  // Sum segments and apply the bias
  always_comb begin
    seg_sum = bias;
    for (int s = 0; s < SEG_NUM; s++) begin
      seg_sum = seg_sum + TOTAL_W'(seg_count[s]);
    end
  end

  always_ff @(posedge clk) begin
    total <= seg_sum;
  end
endmodule
