// Encoder candidate cost checker

module sqb_enc_decide_cost_chk
  import sqb_enc_pkg::*;
#(
    parameter int unsigned CAND_SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic drop,
    input logic choose,
    input logic [2:0] choose_step,
    input logic choose_found,
    input logic chosen,
    input logic [CAND_SLOTS-1:0] cand_eval,
    input logic inter_win,
    input logic i16_win,
    input logic i4_win,

    input logic mc_valid,
    input logic mc_ready,
    input mv_t mc_mv,
    input logic chroma_req_valid,
    input logic [1:0] chroma_req_mode,
    input logic intra_ready,

    input logic satd_valid,
    input logic [4:0] satd_tag
);
  localparam int unsigned COST_STAGES = 4;
  localparam int unsigned CANDIDATES = 3;
  localparam int unsigned TAG_CHROMA = 4;

  logic [2:0] since_drop;

  // Count the cycles since the drop count, to the depth of the vector cost pipeline
  always_ff @(posedge clk) begin
    if (!rst_n || flush || drop) begin
      since_drop <= '0;
    end else if (since_drop != 3'(COST_STAGES)) begin
      since_drop <= since_drop + 3'd1;
    end
  end

  // Vector costs settled before the choice reads them
  a_cost_settled :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      choose && choose_step == '0 && (|cand_eval) |-> since_drop == 3'(COST_STAGES));

  // One winner, and I16x16 always among the choices
  a_choice_found :
  assert property (@(posedge clk) disable iff (!rst_n || flush) chosen |-> choose_found);

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      chosen |-> $onehot({inter_win, i16_win, i4_win}));

  // Candidate and chroma requests held until taken
  a_mc_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      mc_valid && !mc_ready |=> mc_valid && $stable(mc_mv));

  a_chroma_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      chroma_req_valid && !intra_ready |=> chroma_req_valid && $stable(chroma_req_mode));

  // SATD results only of candidates and chroma modes
  a_satd_tag :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      satd_valid |-> satd_tag < 5'(CANDIDATES) ||
          (satd_tag >= 5'(TAG_CHROMA) && satd_tag < 5'(TAG_CHROMA + 4)));
endmodule
