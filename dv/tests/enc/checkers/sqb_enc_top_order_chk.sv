// Frame order checker

module sqb_enc_top_order_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  localparam int unsigned OPEN_W = 6;

  logic ar_waiting;
  logic aw_waiting;
  logic ar_new;
  logic aw_new;
  logic b_take;
  logic [OPEN_W-1:0] writes_open;
  logic [OPEN_W-1:0] old_writes;

  assign ar_new = m_axi_arvalid && !ar_waiting;
  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign b_take = m_axi_bvalid && m_axi_bready;

  // Count writes without their response, and those presented before the latest frame start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting  <= 1'b0;
      aw_waiting  <= 1'b0;
      writes_open <= '0;
      old_writes  <= '0;
    end else begin
      ar_waiting  <= m_axi_arvalid && !m_axi_arready;
      aw_waiting  <= m_axi_awvalid && !m_axi_awready;
      writes_open <= writes_open + OPEN_W'(aw_new) - OPEN_W'(b_take);
      if (start) begin
        old_writes <= writes_open + OPEN_W'(aw_new) - OPEN_W'(b_take);
      end else if (b_take && old_writes != '0) begin
        old_writes <= old_writes - OPEN_W'(1);
      end
    end
  end

  // Check that a frame starts only after every earlier write has its response, and reads after
  a_order_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> writes_open == '0 && !m_axi_awvalid);

  a_order_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> old_writes == '0);
endmodule
