// Array invariants

module sqb_array_chk
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic plane_mode,
    input logic vec_valid,
    input logic wrow_valid,
    input logic acc_valid,
    input logic tile_end,
    input logic emitting,
    input logic signed [LANES-1:0][SEGS-1:0][ACC_W-1:0] acc_next
);
  // Check the weight row arrives with its vector
  a_row_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid == wrow_valid);

  // Check a new tile never lands on one still leaving
  a_tile_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tile_end |-> !emitting);

  // Check the binary accumulator bound per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_binary_bound :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        acc_valid && !plane_mode |->
        ($signed(
        acc_next[l][0]
    ) <= $signed(
        ACC_W'(BIN_SUM_BOUND)
    )) && ($signed(
        acc_next[l][0]
    ) >= -$signed(
        ACC_W'(BIN_SUM_BOUND)
    )));
  end
endmodule
