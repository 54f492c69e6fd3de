// Encoder source buffer checker

module sqb_enc_srcbuf_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,
    input logic [MB_ADDR_W-1:0] pos_addr,
    input logic take,
    input logic retire,
    input logic present,
    input logic req_valid,
    input logic req_ready,
    input logic [AXI_AW-1:0] req_addr,
    input logic [BURST_W-1:0] req_beats,
    input logic rsp_valid,
    input logic rsp_last,

    // Buffer slots
    input logic read_valid,
    input logic land_slot,
    input logic current_slot
);
  logic [1:0] in_flight;

  sqb_enc_fetch_chk u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_start  (frame_start),
      .frame_running(frame_running),
      .frame_stop   (frame_stop),
      .pos_addr     (pos_addr),
      .take         (take),
      .retire       (retire),
      .present      (present),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_addr     (req_addr),
      .req_beats    (req_beats),
      .rsp_valid    (rsp_valid),
      .rsp_last     (rsp_last),
      .in_flight    (in_flight)
  );

  // Reads only for a macroblock in stage 2
  a_read_taken :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) read_valid |-> in_flight != '0);

  // No beat lands in the slot that the MB in stage 2 reads
  a_land_slot :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rsp_valid && in_flight != '0 |-> land_slot != current_slot);
endmodule
