// Encoder side-information fetch checker

module sqb_enc_side_chk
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

    // Records to mode decision and the beat FIFO
    input logic side_valid,
    input logic side_ready,
    input side_rec_t side_rec,
    input logic fifo_ready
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

  // Records held until taken, and taken only for an MB in stage 2
  a_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start || frame_stop)
      side_valid && !side_ready |=> side_valid && $stable(
      side_rec
  ));

  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      side_valid && side_ready |-> in_flight != '0);

  // The beat FIFO never refuses a beat, because the DMA does not wait
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) rsp_valid |-> fifo_ready);
endmodule
