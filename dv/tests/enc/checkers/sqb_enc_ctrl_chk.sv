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
    input logic wr_idle
);
  localparam int unsigned COUNT_W = MB_ADDR_W + 1;

  logic in_flight;
  logic handover;
  logic [COUNT_W-1:0] handovers;
  logic [COUNT_W-1:0] decided;
  logic [COUNT_W-1:0] committed;
  logic [COUNT_W-1:0] coded;
  logic frame_end;

  assign handover = mb_valid && mb_ready;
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
      handovers <= handovers + COUNT_W'(handover);
      decided <= decided + COUNT_W'(mb_done);
      committed <= committed + COUNT_W'(coef_commit);
      coded <= coded + COUNT_W'(coef_taken);
    end
  end

  // Frame ordering
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !in_flight)
  else $error("ctrl: frame start while a frame is in flight");
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |-> in_flight)
  else $error("ctrl: frame done with no frame in flight");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({frame_done, frame_error, frame_start}))
  else $error("ctrl: frame start, done and error in one cycle");

  // Handover only with every fetcher holding the macroblock's data
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> &present)
  else $error("ctrl: macroblock handed over before every fetcher was present");
  assert property (@(posedge clk) disable iff (!rst_n) mb_valid |-> frame_running && !frame_stop)
  else $error("ctrl: macroblock offered outside a running frame");
  assert property (@(posedge clk) disable iff (!rst_n) take == {3{handover}} && retire == {3{mb_done}})
  else $error("ctrl: fetchers told of a handover or retirement that did not happen");

  // Done, error and abort only with every stage idle
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end && in_flight |-> handovers == decided && committed == coded && rd_idle && wr_idle)
  else $error("ctrl: frame ended with a stage busy");
endmodule
