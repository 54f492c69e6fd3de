// Encoder write DMA checker

module sqb_enc_dma_wr_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_AW-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [AXI_DW-1:0] m_axi_wdata,
    input logic [AXI_STRBW-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  localparam int unsigned QUEUE = 32;
  localparam int unsigned POINTER_W = $clog2(QUEUE);
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 2);

  logic aw_taken;
  logic aw_held;
  logic aw_new;
  logic w_taken;
  logic b_taken;
  logic [QUEUE-1:0][7:0] lengths;
  logic [POINTER_W:0] write_pointer;
  logic [POINTER_W:0] read_pointer;
  logic [POINTER_W:0] queued;
  logic [7:0] beat;
  logic [7:0] length;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [12:0] burst_end;

  assign aw_taken = m_axi_awvalid && m_axi_awready;
  assign aw_new = m_axi_awvalid && !aw_held;
  assign w_taken = m_axi_wvalid && m_axi_wready;
  assign b_taken = m_axi_bvalid && m_axi_bready;
  assign queued = write_pointer - read_pointer;
  assign length = (queued != '0) ? lengths[read_pointer[POINTER_W-1:0]] : m_axi_awlen;
  assign burst_end = 13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen, 4'd0}) + 13'(BEAT_BYTES);

  // Note the length of every burst whose address was issued and whose data has not ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      write_pointer <= '0;
      read_pointer <= '0;
      beat <= '0;
      outstanding <= '0;
    end else begin
      aw_held <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        lengths[write_pointer[POINTER_W-1:0]] <= m_axi_awlen;
        write_pointer <= write_pointer + (POINTER_W + 1)'(1);
      end
      if (w_taken) begin
        beat <= m_axi_wlast ? 8'd0 : beat + 8'd1;
        if (m_axi_wlast) begin
          read_pointer <= read_pointer + (POINTER_W + 1)'(1);
        end
      end
      outstanding <= outstanding + OUTSTANDING_W'(aw_taken) -
          OUTSTANDING_W'(b_taken && outstanding != '0);
    end
  end

  // Address held until taken, inside the burst and page limits
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'(MAX_BURST) && m_axi_awaddr[3:0] == '0 &&
      burst_end <= 13'(PAGE_BYTES));

  // Data held until taken
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // No data beat before its address is issued
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> queued != '0 || aw_new);

  // awlen + 1 beats a burst, wlast on the last
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == (beat == length));

  a_w_beats :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> beat <= length);

  // At most sixteen writes outstanding, and no response without one
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(MAX_OUTSTANDING));

  a_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) queued <= (POINTER_W + 1)'(MAX_OUTSTANDING));
endmodule
