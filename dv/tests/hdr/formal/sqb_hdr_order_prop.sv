// Frame ordering at the memory port

module sqb_hdr_order_prop (
    input logic clk,
    input logic rst_n,

    // Frame taken from the queue, and its end (done, error or abort)
    input logic take,
    input logic finish,

    // Memory port handshakes
    input logic m_axi_arvalid,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  localparam int unsigned OPEN_W = 5;

  logic aw_take;
  logic b_take;
  logic [OPEN_W-1:0] writes_open;
  logic [OPEN_W-1:0] writes_next;
  logic [OPEN_W-1:0] earlier_open;
  logic running;
  logic [1:0] frames;
  logic wrote;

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

  // Every burst open when a frame is taken belongs to an earlier frame, and responses return in
  // order, so the first responses after the take close those bursts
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

  // Writes only inside their frame, no request pending at a take, and no read request while a
  // write of an earlier frame waits for its response
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_awvalid) begin
        p_writes_in_frame : assert (running);
      end
      if (take) begin
        p_take_quiet : assert (!m_axi_arvalid && !m_axi_awvalid);
      end
      if (m_axi_arvalid) begin
        p_read_after_writes : assert (earlier_open == '0);
      end
    end
  end

  // Reach a read request of a frame taken after a frame that wrote
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames <= '0;
      wrote  <= 1'b0;
    end else begin
      if (take && frames != 2'd3) begin
        frames <= frames + 2'd1;
      end
      if (b_take && frames == 2'd1) begin
        wrote <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_read_after_written_frame : cover (m_axi_arvalid && wrote && frames == 2'd2);
    end
  end
endmodule
