// Write DMA burst checker

module sqb_enc_dma_wr_order_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned START_WAIT = 4;

  logic aw_waiting;
  logic aw_new;
  logic w_take;
  logic [OPEN_W-1:0] writes_open;
  logic [7:0] lengths[32];
  logic [4:0] head;
  logic [4:0] tail;
  logic owed;
  logic [7:0] beat_index;
  logic in_burst;
  logic [7:0] waited;

  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign owed   = (head != tail) || aw_new;

  // Keep the length of every presented burst in order, and count the beats of the head burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
      writes_open <= '0;
      head <= '0;
      tail <= '0;
      beat_index <= '0;
      in_burst <= 1'b0;
      waited <= '0;
    end else begin
      aw_waiting  <= m_axi_awvalid && !m_axi_awready;
      writes_open <= writes_open + OPEN_W'(aw_new) - OPEN_W'(m_axi_bvalid && m_axi_bready);
      // A single-beat burst whose beat goes with its address, with no burst owed before it, is
      // complete at once and is not kept
      if (aw_new && !(w_take && m_axi_wlast && (head == tail))) begin
        lengths[tail] <= m_axi_awlen;
        tail <= tail + 5'd1;
      end
      if (w_take) begin
        in_burst   <= !m_axi_wlast;
        beat_index <= m_axi_wlast ? '0 : beat_index + 8'd1;
        if (m_axi_wlast && head != tail) begin
          head <= head + 5'd1;
        end
      end
      waited <= (owed && !m_axi_wvalid) ? waited + 8'd1 : '0;
    end
  end

  // Check the beats of every burst against its length
  a_wr_beat_has_address :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> owed);

  a_wr_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take && head != tail |-> m_axi_wlast == (beat_index == lengths[head]));

  a_wr_first_burst_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take && head == tail |-> m_axi_wlast == (m_axi_awlen == '0));

  // Check the outstanding limit and that every presented burst sends its data
  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(writes_open) <= MAX_OUTSTANDING);

  a_wr_burst_steady :
  assert property (@(posedge clk) disable iff (!rst_n) in_burst |-> m_axi_wvalid);

  a_wr_burst_starts :
  assert property (@(posedge clk) disable iff (!rst_n) int'(waited) < START_WAIT);
endmodule
