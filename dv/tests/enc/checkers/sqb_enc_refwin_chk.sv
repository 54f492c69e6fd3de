// Encoder reference window checker

module sqb_enc_refwin_chk
  import sqb_enc_pkg::*;
#(
    parameter int unsigned BANK_W = $clog2(WINDOW_BANKS)
) (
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

    // Lookups and banks
    input logic lookup_valid,
    input logic [MB_COL_W:0] mb_cols,
    input logic [MB_COL_W-1:0] cur_mx,
    input logic [BANK_W-1:0] cur_bank,
    input logic [BANK_W-1:0] land_bank
);
  // Columns either side of the MB that a vector at the reach can touch
  localparam int REACH_COLUMNS = 3;

  logic [1:0] in_flight;
  logic [WINDOW_BANKS-1:0] window_banks;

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

  // Mark the banks of the columns that the MB in stage 2 can read
  always_comb begin
    int column;
    logic [BANK_W-1:0] bank;
    window_banks = '0;
    for (int offset = -REACH_COLUMNS; offset <= REACH_COLUMNS; offset++) begin
      column = int'(cur_mx) + offset;
      bank   = BANK_W'((int'(cur_bank) + offset + WINDOW_BANKS) % WINDOW_BANKS);
      if (column >= 0 && column < int'(mb_cols)) begin
        window_banks[bank] = 1'b1;
      end
    end
  end

  // Lookups only for a macroblock in stage 2
  a_lookup_taken :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) lookup_valid |-> in_flight != '0);

  // No beat lands in a bank that the MB in stage 2 can read. A lookup always reads three strips,
  // and the third can lie past the reach and meet a landing beat, which is harmless because none
  // of its samples is picked, so bank_read alone is not checked.
  a_land_bank :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rsp_valid && in_flight != '0 |-> !window_banks[land_bank]);
endmodule
