// Read DMA proof harness

module sqb_enc_dma_rd_formal
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input logic start,
    input logic stop,

    // Fetcher requests
    input logic [2:0] req_valid,
    input logic [2:0][AXI_AW-1:0] req_addr,
    input logic [2:0][BURST_W-1:0] req_beats,

    // Memory read port
    input logic m_axi_arready,
    input logic [AXI_IDW-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,

    // Burst to follow
    input logic pick
);
  localparam int unsigned OPEN_W = 6;
  localparam int unsigned ORDER_W = 6;

  sqb_enc_frame_if frame ();
  sqb_enc_rdreq_if rd_win ();
  sqb_enc_rdreq_if rd_src ();
  sqb_enc_rdreq_if rd_side ();
  sqb_enc_err_if err ();

  logic [AXI_AW-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic booted = 1'b0;

  // Drive the free inputs
  assign frame.cfg = '0;
  assign frame.start = start;
  assign frame.stop = stop;
  assign frame.running = 1'b1;
  assign rd_win.req_valid = req_valid[0];
  assign rd_win.req_addr = req_addr[0];
  assign rd_win.req_beats = req_beats[0];
  assign rd_src.req_valid = req_valid[1];
  assign rd_src.req_addr = req_addr[1];
  assign rd_src.req_beats = req_beats[1];
  assign rd_side.req_valid = req_valid[2];
  assign rd_side.req_addr = req_addr[2];
  assign rd_side.req_beats = req_beats[2];

  sqb_enc_dma_rd u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame        (frame),
      .rd_win       (rd_win),
      .rd_src       (rd_src),
      .rd_side      (rd_side),
      .err          (err),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end

  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end

  // Count bursts from their address to their last beat
  logic ar_waiting;
  logic ar_new;
  logic r_take;
  logic r_last;
  logic [OPEN_W-1:0] reads_open;

  assign ar_new = m_axi_arvalid && !ar_waiting;
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_last = r_take && m_axi_rlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      reads_open <= '0;
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      reads_open <= reads_open + OPEN_W'(m_axi_arvalid && m_axi_arready) - OPEN_W'(r_last);
    end
  end

  // Frame control starts a frame only on an idle DMA, and fetchers ask for 1 to 16 beats
  always_comb begin
    if (rst_n && start) begin
      a_start_idle : assume (err.idle && !stop);
    end
    if (rst_n && req_valid[0]) begin
      a_win_beats : assume (req_beats[0] != '0 && req_beats[0] <= BURST_W'(MAX_BURST));
    end
    if (rst_n && req_valid[1]) begin
      a_src_beats : assume (req_beats[1] != '0 && req_beats[1] <= BURST_W'(MAX_BURST));
    end
    if (rst_n && req_valid[2]) begin
      a_side_beats : assume (req_beats[2] != '0 && req_beats[2] <= BURST_W'(MAX_BURST));
    end
  end

  // The memory returns data only for bursts whose address it took
  always_comb begin
    if (rst_n && m_axi_rvalid) begin
      a_data_owed : assume (reads_open != '0);
    end
  end

  // Note errors and teardown until the next frame
  logic dropping;
  logic [2:0] routed;

  assign routed = {rd_side.rsp_valid, rd_src.rsp_valid, rd_win.rsp_valid};

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      dropping <= 1'b0;
    end else if (stop || (r_take && m_axi_rresp[1])) begin
      dropping <= 1'b1;
    end
  end

  // Follow one request, picked freely, from its grant to its last beat
  logic [2:0] granted;
  logic [ORDER_W-1:0] issued;
  logic [ORDER_W-1:0] finished;
  logic following;
  logic [ORDER_W-1:0] followed;
  logic [2:0] followed_dest;

  assign granted = {rd_side.req_ready, rd_src.req_ready, rd_win.req_ready};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      finished <= '0;
      following <= 1'b0;
      followed <= '0;
      followed_dest <= '0;
    end else begin
      issued   <= issued + ORDER_W'(granted != '0);
      finished <= finished + ORDER_W'(r_last);
      if (!following && pick && granted != '0) begin
        following <= 1'b1;
        followed <= issued;
        followed_dest <= granted;
      end else if (following && r_last && finished == followed) begin
        following <= 1'b0;
      end
    end
  end

  // Outstanding reads, ready and routing
  always_comb begin
    if (rst_n) begin
      p_rd_outstanding : assert (int'(reads_open) + int'(m_axi_arvalid) <= MAX_OUTSTANDING);
      p_rd_grant_one : assert ($countones(granted) <= 1);
      p_rd_route_one : assert ($countones(routed) <= 1);
      if (r_take) begin
        p_rd_route_beat : assert (dropping ? routed == '0 : $countones(routed) == 1);
      end
      if (r_take && following && finished == followed && !dropping) begin
        p_rd_route_dest : assert (routed == followed_dest);
      end
      if (!r_take) begin
        p_rd_route_idle : assert (routed == '0);
      end
    end
    p_rd_ready : assert (m_axi_rready == rst_n);
  end

  // Invariants that let the induction close, each proved with the properties
  localparam int unsigned TAG_BODY = MAX_OUTSTANDING - 1;

  logic [3:0] read_ptr;
  logic [3:0] write_ptr;
  logic [4:0] tag_count;
  logic tags_valid;

  assign read_ptr  = u_dma_rd.u_tags.read_ptr;
  assign write_ptr = u_dma_rd.u_tags.write_ptr;
  assign tag_count = u_dma_rd.tag_count;

  always_comb begin
    tags_valid = (tag_count == '0) || (u_dma_rd.u_tags.head_data != 2'd3);
    for (int position = 0; position < TAG_BODY; position++) begin
      if (5'(position) + 5'd1 < tag_count &&
          u_dma_rd.u_tags.storage[(int'(read_ptr)+position)%TAG_BODY] == 2'd3) begin
        tags_valid = 1'b0;
      end
    end
  end

  // Destination held for the followed burst, as the one-hot grant
  logic [ORDER_W-1:0] followed_position;
  logic [1:0] followed_tag;
  logic [2:0] followed_tag_dest;

  assign followed_position = followed - finished;

  always_comb begin
    followed_tag = u_dma_rd.u_tags.head_data;
    if (followed_position != '0) begin
      followed_tag = u_dma_rd.u_tags.storage[(int'(read_ptr)+int'(followed_position)-1)%TAG_BODY];
    end
    followed_tag_dest = 3'b001 << followed_tag;
  end

  always_comb begin
    if (rst_n && following) begin
      h_rd_followed_tag : assert (followed_tag_dest == followed_dest);
    end
  end

  always_comb begin
    if (rst_n) begin
      h_rd_pointers : assert (read_ptr < 4'(TAG_BODY) && write_ptr < 4'(TAG_BODY));
      h_rd_body :
      assert ((tag_count == '0 && write_ptr == read_ptr) ||
              (tag_count != '0 && (int'(write_ptr) + TAG_BODY - int'(read_ptr)) % TAG_BODY ==
                                  (int'(tag_count) - 1) % TAG_BODY));
      h_rd_dest : assert (tags_valid);
      h_rd_open : assert (int'(u_dma_rd.outstanding) == int'(reads_open) + int'(m_axi_arvalid));
      h_rd_tags : assert (u_dma_rd.tag_count == u_dma_rd.outstanding);
      h_rd_waiting : assert (!ar_waiting || m_axi_arvalid);
      h_rd_blocked : assert (dropping == u_dma_rd.blocked);
      h_rd_following :
      assert (!following || (followed - finished) < OPEN_W'(reads_open) + OPEN_W'(m_axi_arvalid));
      h_rd_order : assert (issued - finished == OPEN_W'(u_dma_rd.outstanding));
    end
  end

  // Reach a routed beat of a followed burst behind another burst, and the drop after an error
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_rd_route_dest :
      cover (r_take && following && finished == followed && followed != '0 &&
                               !dropping && followed_dest[2]);
      c_rd_dropped : cover (r_take && dropping && reads_open > OPEN_W'(1));
      c_rd_full : cover (reads_open == OPEN_W'(MAX_OUTSTANDING));
    end
  end
endmodule
