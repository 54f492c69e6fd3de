// Write DMA proof properties

module sqb_hdr_dma_wr_prop
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Burst picked for following, offered with each new address
    input logic pick,

    // Frame control
    input logic start,
    input logic stop,
    input logic done,
    input logic idle,
    input logic beats_held,

    // Write port
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);
  localparam int unsigned ORDER_W = 5;

  logic aw_waiting;
  logic aw_new;
  logic w_take;
  logic w_last;
  logic [ORDER_W-1:0] appeared;
  logic [ORDER_W-1:0] completed;
  logic following;
  logic [ORDER_W-1:0] followed;
  logic [7:0] followed_len;
  logic [7:0] followed_beats;
  logic followed_beat;
  logic [7:0] beat_len;
  logic [7:0] beat_index;
  logic [ORDER_W-1:0] writes_open;
  logic writing;

  // Number the bursts by the order their addresses appear, and by the order their data ends
  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign w_last = w_take && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
      appeared   <= '0;
      completed  <= '0;
    end else begin
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      appeared   <= appeared + ORDER_W'(aw_new);
      completed  <= completed + ORDER_W'(w_last);
    end
  end

  // Count bursts from their address to their response, and note the frame's writing time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
    end else begin
      writes_open <= writes_open + ORDER_W'(aw_new) - ORDER_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing <= 1'b0;
    end else if (start) begin
      writing <= 1'b1;
    end else if (done || stop) begin
      writing <= 1'b0;
    end
  end

  // Idle and done only once every burst has its response, and done and addresses only while
  // writing
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (idle) begin
        p_frame_idle : assert (writes_open == '0 && !m_axi_awvalid && !beats_held);
      end
      if (done) begin
        p_frame_done : assert (writes_open == '0 && !m_axi_awvalid);
        p_frame_done_writing : assert (writing);
      end
      if (aw_new) begin
        p_frame_address : assert (writing);
      end
    end
  end

  // Follow one burst, picked freely, from its address to its last beat
  assign followed_beat = w_take && (following ? completed == followed :
                                    aw_new && pick && completed == appeared);
  assign beat_len = following ? followed_len : m_axi_awlen;
  assign beat_index = following ? followed_beats : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      following <= 1'b0;
      followed <= '0;
      followed_len <= '0;
      followed_beats <= '0;
    end else begin
      if (!following && aw_new && pick) begin
        following <= 1'b1;
        followed <= appeared;
        followed_len <= m_axi_awlen;
      end
      if (followed_beat) begin
        followed_beats <= beat_index + 8'd1;
        if (m_axi_wlast) begin
          following <= 1'b0;
          followed_beats <= '0;
        end
      end
    end
  end

  // Each beat belongs to a burst whose address has appeared, and data follows address order
  always_ff @(posedge clk) begin
    if (rst_n && w_take) begin
      p_beat_has_address : assert (completed != appeared || aw_new);
    end
  end

  // The followed burst carries exactly awlen + 1 beats, with wlast on the last
  always_ff @(posedge clk) begin
    if (rst_n && followed_beat) begin
      p_burst_beats : assert (m_axi_wlast == (beat_index == beat_len));
    end
  end

  // Reach the end of a followed burst of more than one beat behind another burst
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_burst_end : cover (followed_beat && m_axi_wlast && beat_len != '0 && followed != '0);
    end
  end
endmodule
