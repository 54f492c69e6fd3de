// Encoder read DMA checker

module sqb_enc_dma_rd_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_AW-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,

    // Beat routing
    input logic tag_valid,
    input logic [2:0] rsp_valid,
    input logic [2:0] req_valid,
    input logic [2:0] req_ready
);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 2);

  logic [OUTSTANDING_W-1:0] outstanding;
  logic [12:0] burst_end;

  // Count bursts accepted and not yet finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(m_axi_arvalid && m_axi_arready) -
          OUTSTANDING_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast && outstanding != '0);
    end
  end

  assign burst_end = 13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen, 4'd0}) + 13'(BEAT_BYTES);

  // Address channel held until taken, inside the burst and page limits
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8'(MAX_BURST) && m_axi_araddr[3:0] == '0 &&
      burst_end <= 13'(PAGE_BYTES));

  // At most sixteen bursts outstanding
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(MAX_OUTSTANDING));

  // Data channel always ready out of reset, never in it
  a_rready :
  assert property (@(posedge clk) rst_n == m_axi_rready);

  // Beats go to one fetcher, and only with a tag
  a_route_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));

  a_route_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid != '0 |-> tag_valid && m_axi_rvalid && m_axi_rready);

  // One fetcher granted at a time
  a_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      req_ready
  ) && (req_ready & ~req_valid) == '0);
endmodule
