// Merge invariants

module sqb_hdr_merge_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned LATENCY = 17
) (
    input logic clk,
    input logic rst_n,
    input logic slot_valid,
    input pos_t slot_pos,
    input logic lin_valid,
    input pos_t lin_pos,
    input logic count_valid
);
  logic [LATENCY-1:0] valid_pipe;
  pos_t pos_pipe[LATENCY];
  logic count_expected;

  // Delay the slot by the merge latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
      count_expected <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], slot_valid};
      count_expected <= slot_valid && !slot_pos.flush;
    end
  end

  always_ff @(posedge clk) begin
    pos_pipe[0] <= slot_pos;
    for (int s = 1; s < LATENCY; s++) begin
      pos_pipe[s] <= pos_pipe[s-1];
    end
  end

  // Check every slot leaves exactly its latency later
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lin_valid == valid_pipe[LATENCY-1]);

  // Check the position is carried unchanged
  a_pos_carried :
  assert property (@(posedge clk) disable iff (!rst_n) lin_valid |-> lin_pos == pos_pipe[LATENCY-1]);

  // Check one count for each pixel slot and none for a flush slot
  a_count_slot :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid == count_expected);
endmodule
