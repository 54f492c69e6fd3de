// HDR read DMA checker

module sqb_hdr_dma_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned STREAMS = READ_STREAMS,
    parameter int unsigned HELD_W  = $clog2(STREAM_BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Read port
    input logic [AXI_AW-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,

    // Frame control
    input logic start,
    input logic stop,
    input logic idle,
    input logic error,

    // Unit state
    input logic [STREAMS-1:0] grant,
    input logic [STREAMS-1:0][BURST_W-1:0] size,
    input logic beat,
    input logic beat_last,
    input logic [$clog2(STREAMS)-1:0] beat_stream,
    input logic tag_push,
    input logic tag_ready,
    input logic tag_valid,
    input logic [STREAMS-1:0] push_valid,
    input logic [STREAMS-1:0][HELD_W-1:0] held,
    input logic [STREAMS-1:0] head_ready,
    input logic [STREAMS-1:0] head_push,
    input logic [STREAMS-1:0] take
);
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned FLIGHT_W = 8;

  logic [OUTSTANDING_W-1:0] reads_out;
  logic [STREAMS-1:0][FLIGHT_W-1:0] in_flight;
  logic stopped;
  logic reported;

  // Count reads accepted and not yet finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + OUTSTANDING_W'(m_axi_arvalid && m_axi_arready) -
          OUTSTANDING_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Count beats requested and not yet in each buffer
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_flight[s] <= '0;
      end else begin
        in_flight[s] <= in_flight[s] + (grant[s] ? FLIGHT_W'(size[s]) : '0) -
            FLIGHT_W'(beat && (beat_stream == $clog2(STREAMS)'(s)));
      end
    end

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        (FLIGHT_W + 1)'(in_flight[s]) + (FLIGHT_W + 1)'(held[s]) <= (FLIGHT_W + 1)'(STREAM_BEATS));

    a_buffer_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) held[s] <= HELD_W'(STREAM_BEATS));

    a_head_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) head_push[s] |-> head_ready[s]);
  end

  // Track stop and the first error of a frame
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stopped  <= 1'b0;
      reported <= 1'b0;
    end else begin
      if (stop) begin
        stopped <= 1'b1;
      end
      if (error) begin
        reported <= 1'b1;
      end
    end
  end

  // Address held until accepted
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  // Legal bursts that never cross 4 KiB
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arlen < 8'(MAX_BURST)) && (m_axi_araddr[3:0] == '0) &&
      ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256));

  // At most eight reads outstanding, and every beat taken while any is
  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      reads_out <= OUTSTANDING_W'(MAX_OUTSTANDING));

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) (reads_out != '0) |-> m_axi_rready);

  // Tags neither overflow nor underflow, and bursts end on rlast
  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_ready);

  a_tag_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> tag_valid);

  a_rlast_on_tag :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> (m_axi_rlast == beat_last));

  // No burst after a stop, one error a frame, and idle means nothing outstanding
  a_no_grant_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) (stopped || stop) |-> (grant == '0));

  a_no_push_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |=> (push_valid == '0) || start);

  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> !reported);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (reads_out == '0) && !m_axi_arvalid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);

  // No pixel is taken in the start cycle, so the unpacker counts only dropped beats then
  a_no_take_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (take == '0));

  // Nothing driven out of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_rready && !error);

  c_eight_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) reads_out == OUTSTANDING_W'(MAX_OUTSTANDING));
endmodule
