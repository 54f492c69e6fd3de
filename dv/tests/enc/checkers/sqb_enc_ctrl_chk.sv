// Encoder frame control checker

module sqb_enc_ctrl_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,
    input logic frame_done,
    input logic frame_error,
    input logic abort_done,

    input logic mb_valid,
    input logic mb_ready,
    input logic mb_done,
    input logic [2:0] present,
    input logic [2:0] take,
    input logic [2:0] retire,

    input logic coef_commit,
    input logic coef_taken,
    input logic rd_idle,
    input logic wr_idle,
    input logic rd_error,
    input logic wr_error,
    input logic overflow,
    input logic flushed
);
  localparam int unsigned TALLY_W = MB_ADDR_W + 1;

  logic in_flight;
  logic handover;
  logic [TALLY_W-1:0] handovers;
  logic [TALLY_W-1:0] decided;
  logic [TALLY_W-1:0] committed;
  logic [TALLY_W-1:0] coded;
  logic frame_end;

  assign handover  = mb_valid && mb_ready;
  assign frame_end = frame_done || frame_error || abort_done;

  // Track the frame in flight and its macroblocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
    end else if (frame_start) begin
      in_flight <= 1'b1;
    end else if (frame_end) begin
      in_flight <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      handovers <= '0;
      decided <= '0;
      committed <= '0;
      coded <= '0;
    end else begin
      handovers <= handovers + TALLY_W'(handover);
      decided <= decided + TALLY_W'(mb_done);
      committed <= committed + TALLY_W'(coef_commit);
      coded <= coded + TALLY_W'(coef_taken);
    end
  end

  // Frame ordering
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !in_flight);

  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> in_flight);

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {frame_done, frame_error, frame_start}
  ));

  // Start cycle alone, with no handover, and every unit flag cleared after it
  a_start_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> !frame_start);

  a_start_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !mb_valid && !frame_running &&
      !frame_done && !frame_error);

  a_flags_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |=> !rd_error && !wr_error &&
      !overflow && !flushed);

  // Handover only with every fetcher holding the macroblock's data
  a_handover_present :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> &present);

  a_stop_not_running :
  assert property (@(posedge clk) disable iff (!rst_n) !(frame_stop && frame_running));

  a_offer_running :
  assert property (@(posedge clk) disable iff (!rst_n) mb_valid |-> frame_running && !frame_stop);

  a_fetch_events :
  assert property (@(posedge clk) disable iff (!rst_n) take == {3{handover}} && retire == {3{mb_done}});

  // Done, error and abort only with every stage idle
  a_end_mbs :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && in_flight |-> handovers == decided);

  a_end_coef :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && in_flight |-> committed == coded);

  a_end_dma :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && in_flight |-> rd_idle && wr_idle);

  // A completed frame leaves both DMA directions idle until the next start
  a_done_settled :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> rd_idle && wr_idle);
endmodule
