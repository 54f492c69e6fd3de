// Weight buffer checker

module sqb_wbuf_chk
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic issue_valid,
    input logic issue_slot,
    input logic issue_group_last,
    input logic wrow_valid,
    input logic load_valid,
    input logic load_ready,
    input logic load_slot,
    input logic [31:0] load_addr,
    input logic [CHUNK_W-1:0] load_rows,
    input logic [1:0] loaded,
    input logic [1:0] released,
    input logic req_valid,
    input logic req_ready,
    input logic [AXI_AW-1:0] req_addr,
    input logic [REQ_BEATS_W-1:0] req_beats,
    input logic rsp_valid,
    input logic [1:0] read_enable,
    input logic wbuf_idle
);
  localparam int unsigned WARM_W = 8;
  localparam int unsigned BEATS_PER_ROW = LANES * VEC_BITS / AXI_DW;
  localparam int unsigned OWED_W = 16;

  logic [1:0] filling;
  logic [WARM_W-1:0] since_reset;
  logic [WARM_W-1:0] since_flush;
  logic [OWED_W-1:0] beats_owed;
  logic [CHUNK_W-1:0] load_rows_seen;

  // Remember the rows of the load in progress
  always_ff @(posedge clk) begin
    if (load_valid && load_ready) begin
      load_rows_seen <= load_rows;
    end
  end

  // Track the half being filled from the port alone
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filling <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        if (load_valid && load_ready && (load_slot == half[0])) begin
          filling[half] <= 1'b1;
        end else if (loaded[half]) begin
          filling[half] <= 1'b0;
        end
      end
    end
  end

  // Count cycles since reset and since the last flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != '1) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      since_flush <= '0;
    end else if (since_flush != '1) begin
      since_flush <= since_flush + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beats_owed <= '0;
    end else begin
      beats_owed <= beats_owed + ((req_valid && req_ready) ? OWED_W'(req_beats) : '0) -
          OWED_W'(rsp_valid);
    end
  end

  // Never read a half while it fills
  a_read_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(read_enable & filling)));

  // Rows leave exactly GATHER_LAT cycles after their issue, except those a flush drops
  a_row_latency :
  assert property (@(posedge clk) disable iff (!rst_n || (since_reset <= WARM_W'(GATHER_LAT)))
      wrow_valid |-> $past(
      issue_valid, GATHER_LAT
  ));

  a_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n || flush ||
      (since_reset <= WARM_W'(GATHER_LAT)) || (since_flush < WARM_W'(GATHER_LAT)))
      $past(
      issue_valid, GATHER_LAT
  ) |-> wrow_valid);

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n || (since_reset <= WARM_W'(GATHER_LAT)))
      (released != '0) |-> $past(
      issue_valid && issue_group_last, GATHER_LAT
  ) && (released == (2'b01 << $past(
      issue_slot, GATHER_LAT
  ))));

  a_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) (loaded & ~filling) == '0);

  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) ((filling & ~loaded) != '0) |-> !load_ready);

  // Load requests
  a_load_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> (load_rows != '0) && (32'(load_rows) <= WBUF_ROWS) &&
      (load_addr[3:0] == '0));

  a_load_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      load_valid && !load_ready |=> load_valid && $stable(
      load_slot
  ) && $stable(
      load_addr
  ) && $stable(
      load_rows
  ));

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ));

  a_req_size :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      req_valid && req_ready |-> (req_beats == REQ_BEATS_W'(32'(load_rows_seen) * BEATS_PER_ROW)));

  a_no_extra_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid |-> (beats_owed != '0));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_idle |-> (filling == '0));
endmodule
