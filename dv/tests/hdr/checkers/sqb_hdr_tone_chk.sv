// Tone invariants

module sqb_hdr_tone_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned LATENCY = 5
) (
    input logic clk,
    input logic rst_n,
    input logic lin_valid,
    input pos_t lin_pos,
    input logic [PIX_W-1:0] lin_reference,
    input logic tone_valid,
    input pos_t tone_pos,
    input logic [PIX_W-1:0] tone_reference
);
  logic [LATENCY-1:0] valid_pipe;
  pos_t pos_pipe[LATENCY];
  logic [LATENCY-1:0][PIX_W-1:0] reference_pipe;

  // Delay the input by the tone latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], lin_valid};
    end
  end

  always_ff @(posedge clk) begin
    pos_pipe[0] <= lin_pos;
    reference_pipe[0] <= lin_reference;
    for (int s = 1; s < LATENCY; s++) begin
      pos_pipe[s] <= pos_pipe[s-1];
      reference_pipe[s] <= reference_pipe[s-1];
    end
  end

  // Check every slot leaves exactly its latency later
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) tone_valid == valid_pipe[LATENCY-1]);

  // Check position and reference are carried unchanged
  a_pos_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
      tone_valid |-> tone_pos == pos_pipe[LATENCY-1] && tone_reference == reference_pipe[LATENCY-1]);
endmodule
