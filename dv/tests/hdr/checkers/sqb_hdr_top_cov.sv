// HDR block cover points

module sqb_hdr_top_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Memory port
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,

    // Frame start
    input logic   start,
    input frame_t frame
);
  localparam int unsigned COUNT_W = 8;

  logic rst_n_q;
  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] writes_open;

  // Follow bursts in flight on the memory port
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open <= reads_open + COUNT_W'(m_axi_arvalid && m_axi_arready) -
          COUNT_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + COUNT_W'(m_axi_awvalid && m_axi_awready) -
          COUNT_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  // Frame formats
  c_frame_one_exposure :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.exposures == 2'd1);
  c_frame_two_exposures :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.exposures == 2'd2);
  c_frame_three_exposures :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.exposures == 2'd3);
  c_frame_reference :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.ref_enable);
  c_frame_cfa_rggb :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.cfa == CFA_RGGB);
  c_frame_cfa_grbg :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.cfa == CFA_GRBG);
  c_frame_cfa_gbrg :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.cfa == CFA_GBRG);
  c_frame_cfa_bggr :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.cfa == CFA_BGGR);
  c_frame_partial_beat :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.width[2:0] != '0);
  c_frame_smallest :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && frame.width == DIM_W'(MIN_WIDTH) && frame.height == DIM_W'(MIN_HEIGHT));
  c_frame_bank_one :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame.bank);

  // Reset with read and write bursts in flight
  c_reset_mid_traffic :
  cover property (@(posedge clk) rst_n_q && !rst_n && reads_open != '0 && writes_open != '0);
endmodule
