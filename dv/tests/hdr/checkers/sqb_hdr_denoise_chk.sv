// Denoise invariants

module sqb_hdr_denoise_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned LATENCY = 14
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic win_valid,
    input out_pos_t win_pos,
    input logic out_valid,
    input out_pos_t out_pos
);
  logic [LATENCY-1:0] window_valid;
  out_pos_t window_pos[LATENCY];

  // Model the fixed latency
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      window_valid <= '0;
    end else begin
      window_valid <= {window_valid[LATENCY-2:0], win_valid};
    end
    window_pos[0] <= win_pos;
    for (int s = 1; s < LATENCY; s++) begin
      window_pos[s] <= window_pos[s-1];
    end
  end

  // Check the pipeline is empty when a frame starts
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !win_valid && window_valid == '0);

  // Check every window leaves as one output pixel with its position
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == window_valid[LATENCY-1]);

  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_pos == window_pos[LATENCY-1]);
endmodule
