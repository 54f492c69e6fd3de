// Encoder fetcher handshake checker

module sqb_enc_fetch_chk
  import sqb_enc_pkg::*;
#(
    parameter string NAME = "fetch"
) (
    input logic clk,
    input logic rst_n,

    input logic frame_start,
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
      pending <= pending + PENDING_W'(req_valid && req_ready) - PENDING_W'(rsp_valid && rsp_last);
      in_flight <= in_flight + 2'(take) - 2'(retire);
    end
  end

  // Requests held until taken, within a burst
  assert property (@(posedge clk) disable iff (!rst_n || frame_start || frame_stop)
      req_valid && !req_ready |=> req_valid && $stable(req_addr) && $stable(req_beats))
  else $error("%s: read request dropped or changed before it was taken", NAME);
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_beats != '0 && req_beats <= BURST_W'(MAX_BURST) && req_addr[3:0] == '0)
  else $error("%s: read request of a bad size or alignment", NAME);

  // Beats only for requests taken, as many as each asked for
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PENDING_W'(MAX_OUTSTANDING))
  else $error("%s: more than %0d requests outstanding", NAME, MAX_OUTSTANDING);
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pending != '0)
  else $error("%s: beat with no request outstanding", NAME);
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid && pending != '0 |-> rsp_last == (beat == head_beats - BURST_W'(1)))
  else $error("%s: last beat flag on beat %0d of %0d", NAME, beat, head_beats);

  // Take only what is present; retire only what was taken
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) take |-> present)
  else $error("%s: MB %0d taken before it was present", NAME, pos_addr);
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) retire |-> in_flight != '0)
  else $error("%s: retire with no MB taken", NAME);
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) in_flight <= 2'd2)
  else $error("%s: more than two MBs in stage 2", NAME);

  // Present holds until the MB is taken
  assert property (@(posedge clk) disable iff (!rst_n || frame_start || frame_stop)
      present && !take |=> present || !$stable(pos_addr))
  else $error("%s: present fell for MB %0d before it was taken", NAME, pos_addr);
endmodule
