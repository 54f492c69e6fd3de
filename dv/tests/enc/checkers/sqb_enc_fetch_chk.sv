// Encoder fetcher handshake checker

module sqb_enc_fetch_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // Frame control
    input logic [MB_ADDR_W-1:0] pos_addr,
    input logic take,
    input logic retire,
    input logic present,

    // Read requests and beats
    input logic req_valid,
    input logic req_ready,
    input logic [AXI_AW-1:0] req_addr,
    input logic [BURST_W-1:0] req_beats,
    input logic rsp_valid,
    input logic rsp_last,

    output logic [1:0] in_flight
);
  localparam int unsigned PENDING_W = 6;

  logic [PENDING_W-1:0] pending;
  logic [BURST_W-1:0] head_beats;
  logic [BURST_W-1:0] beat;
  logic [MAX_OUTSTANDING-1:0][BURST_W-1:0] lengths;
  logic [3:0] write_pointer;
  logic [3:0] read_pointer;

  assign head_beats = lengths[read_pointer];

  // Track requests taken and beats returned, and the macroblocks in stage 2
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      pending <= '0;
      beat <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
      in_flight <= '0;
    end else begin
      if (req_valid && req_ready) begin
        lengths[write_pointer] <= req_beats;
        write_pointer <= write_pointer + 4'd1;
      end
      if (rsp_valid) begin
        beat <= rsp_last ? '0 : beat + BURST_W'(1);
        if (rsp_last) begin
          read_pointer <= read_pointer + 4'd1;
        end
      end
      pending   <= pending + PENDING_W'(req_valid && req_ready) - PENDING_W'(rsp_valid && rsp_last);
      in_flight <= in_flight + 2'(take) - 2'(retire);
    end
  end

  // Requests held until taken, within a burst
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start || frame_stop)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ));

  a_req_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_beats != '0 && req_beats <= BURST_W'(MAX_BURST) && req_addr[3:0] == '0);

  // Beats only for requests taken, as many as each asked for
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PENDING_W'(MAX_OUTSTANDING));

  a_beat_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending != '0);

  a_beat_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && pending != '0 |-> rsp_last == (beat == head_beats - BURST_W'(1)));

  // Take only what is present; retire only what was taken
  a_take_present :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) take |-> present);

  a_retire_taken :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) retire |-> in_flight != '0);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) in_flight <= 2'd2);

  // Present holds until the MB is taken while the frame runs. The start cycle is left out in the
  // antecedent, because present still shows the previous frame's state in that cycle.
  a_present_hold :
  assert property (@(posedge clk) disable iff (!rst_n || frame_stop)
      frame_running && !frame_start && present && !take |=> present || !$stable(
      pos_addr
  ));
endmodule
