// Top-level cover points

module sqb_top_cov (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_arvalid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  logic rst_n_q;
  logic [7:0] outstanding;

  // Start from a known state, because these points watch reset itself
  initial begin
    rst_n_q = 1'b0;
    outstanding = '0;
  end

  // Count bursts on the memory port until reset drops them
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 8'(m_axi_arvalid && m_axi_arready) +
          8'(m_axi_awvalid && m_axi_awready) - 8'(m_axi_rvalid && m_axi_rready && m_axi_rlast) -
          8'(m_axi_bvalid && m_axi_bready);
    end
  end

  c_reset_mid_traffic :
  cover property (@(posedge clk) rst_n_q && !rst_n && outstanding != '0);
  c_axil_after_reset :
  cover property (@(posedge clk) !rst_n_q && rst_n && (s_axil_awvalid || s_axil_arvalid));
endmodule
