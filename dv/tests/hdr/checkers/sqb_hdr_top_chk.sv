// HDR block port ordering checker

module sqb_hdr_top_chk (
    input logic clk,
    input logic rst_n,

    // Frame taken from the queue, and its end
    input logic take,
    input logic finish,

    // Memory port handshakes
    input logic m_axi_arvalid,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  localparam int unsigned OPEN_W = 8;

  logic aw_take;
  logic b_take;
  logic [OPEN_W-1:0] writes_open;
  logic [OPEN_W-1:0] writes_next;
  logic [OPEN_W-1:0] earlier_open;
  logic running;
  logic wrote;
  logic first_read;

  // Count write bursts from their address to their response
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign b_take = m_axi_bvalid && m_axi_bready;
  assign writes_next = writes_open + OPEN_W'(aw_take) - OPEN_W'(b_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_next;
    end
  end

  // Bursts open at a take belong to earlier frames, and the first responses after it close them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      earlier_open <= '0;
    end else if (take) begin
      earlier_open <= writes_next;
    end else if (b_take && earlier_open != '0) begin
      earlier_open <= earlier_open - 1'b1;
    end
  end

  // Mark the frame from its take to its end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (take) begin
      running <= 1'b1;
    end else if (finish) begin
      running <= 1'b0;
    end
  end

  // Writes only inside their frame, no request pending at a take, and no read of a frame before
  // the last write response of the frame before it
  a_writes_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> running);

  a_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !m_axi_arvalid && !m_axi_awvalid);

  a_read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> earlier_open == '0);

  // Reads end with their frame too. The port proof leaves the pixel pipeline out, so a frame can
  // complete there with rows still unread, and this one is checked in simulation only.
  a_reads_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> running);

  // Reach the first read of a frame that follows written frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote <= 1'b0;
      first_read <= 1'b0;
    end else begin
      if (b_take) begin
        wrote <= 1'b1;
      end
      if (take) begin
        first_read <= 1'b1;
      end else if (m_axi_arvalid) begin
        first_read <= 1'b0;
      end
    end
  end

  c_first_read_after_writes :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && first_read && wrote);
endmodule
