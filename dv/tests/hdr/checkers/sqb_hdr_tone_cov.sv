// Tone cover points

module sqb_hdr_tone_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [$clog2(TONE_KNOTS)-1:0] index
);
  localparam int unsigned LAST_SEGMENT = TONE_KNOTS - 2;

  // First and last segments of the tone curve
  c_tone_first_segment :
  cover property (@(posedge clk) disable iff (!rst_n) valid && index == '0);
  c_tone_last_segment :
  cover property (@(posedge clk) disable iff (!rst_n) valid && 32'(index) == LAST_SEGMENT);
endmodule
