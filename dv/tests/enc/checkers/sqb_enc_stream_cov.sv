// Stream writer cover points

module sqb_enc_stream_cov (
    input logic clk,
    input logic rst_n,
    input logic escape,
    input logic overflow,
    input logic stop,
    input logic buffer_full
);
  // Emulation prevention
  c_emulation_escape :
  cover property (@(posedge clk) disable iff (!rst_n) escape);

  // Overflow and teardown with the buffer full
  c_overflow_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) overflow && buffer_full);
  c_stop_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) stop && buffer_full);
endmodule
