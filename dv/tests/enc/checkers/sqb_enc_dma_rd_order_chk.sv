// Read DMA burst and routing checker

module sqb_enc_dma_rd_order_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic [2:0] granted,
    input logic [2:0] routed,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic rresp_error,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready
);
  localparam int unsigned OPEN_W = 6;

  logic [OPEN_W-1:0] reads_open;
  logic dropping;
  logic r_take;
  logic [2:0] destinations[32];
  logic [4:0] head;
  logic [4:0] tail;
  logic [2:0] expected;

  assign r_take   = m_axi_rvalid && m_axi_rready;
  assign expected = destinations[head];

  // Count bursts from their address to their last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + OPEN_W'(m_axi_arvalid && m_axi_arready) -
          OPEN_W'(r_take && m_axi_rlast);
    end
  end

  // Note errors and teardown until the next frame
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      dropping <= 1'b0;
    end else if (stop || (r_take && rresp_error)) begin
      dropping <= 1'b1;
    end
  end

  // Keep the destination of every granted request in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (r_take && m_axi_rlast && head != tail) begin
        head <= head + 5'd1;
      end
      if (granted != '0) begin
        destinations[tail] <= granted;
        tail <= tail + 5'd1;
      end
    end
  end

  // Check the outstanding limit and the ready
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(reads_open) + int'(m_axi_arvalid) <= MAX_OUTSTANDING);

  a_rd_ready :
  assert property (@(posedge clk) m_axi_rready == rst_n);

  // Check the grant and the routing of every beat
  a_rd_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted));

  a_rd_route_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !r_take |-> routed == '0);

  a_rd_route_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) r_take && dropping |-> routed == '0);

  a_rd_route_dest :
  assert property (@(posedge clk) disable iff (!rst_n) r_take && !dropping |-> $onehot(
      routed
  ) && head != tail && routed == expected);
endmodule
