// Write DMA proof harness

module sqb_hdr_dma_wr_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input logic   start,
    input logic   stop,
    input frame_t frame,

    // Output pixels and the statistics record
    input logic out_valid,
    input out_pos_t out_pos,
    input logic [PIX_W-1:0] out_pixel,
    input logic stats_valid,
    input logic [AXI_DW-1:0] stats_data,
    input logic stats_last,

    // Memory port
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,

    // Burst to follow
    input logic pick
);
  localparam int unsigned OWED_W = 5;
  localparam int unsigned ORDER_W = 5;
  localparam int unsigned HELD_W = $clog2(OUT_BEATS + 1);

  sqb_hdr_cfg_if cfg ();
  sqb_hdr_wr_if wr ();
  sqb_hdr_out_if out ();
  sqb_hdr_stats_if stats ();

  logic [AXI_AW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [AXI_DW-1:0] m_axi_wdata;
  logic [AXI_STRBW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [OWED_W-1:0] responses_owed;
  logic booted = 1'b0;

  // Drive the free inputs
  assign cfg.frame = frame;
  assign cfg.start = start;
  assign cfg.active = 1'b1;
  assign wr.start = start;
  assign wr.stop = stop;
  assign out.valid = out_valid;
  assign out.pos = out_pos;
  assign out.pixel = out_pixel;
  assign stats.valid = stats_valid;
  assign stats.data = stats_data;
  assign stats.last = stats_last;

  sqb_hdr_dma_wr u_dma_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .wr           (wr),
      .out          (out),
      .stats        (stats),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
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

  // Frame control starts a frame only on an idle DMA, with a frame that passed the push checks
  always_comb begin
    if (rst_n && start) begin
      a_start_idle : assume (wr.idle);
      a_width :
      assume (frame.width >= DIM_W'(MIN_WIDTH) && frame.width <= DIM_W'(MAX_WIDTH) &&
                        !frame.width[0]);
      a_height :
      assume (frame.height >= DIM_W'(MIN_HEIGHT) &&
                         frame.height <= DIM_W'(MAX_HEIGHT) && !frame.height[0]);
      a_out_base : assume (frame.base[STREAM_OUT][3:0] == '0);
      a_out_stride : assume (frame.stride[STREAM_OUT][3:0] == '0);
      a_stats_base : assume (frame.stats_base[$clog2(STATS_ALIGN)-1:0] == '0);
    end
  end

  // The pixel source keeps to its credits, so a beat never arrives at a full buffer
  always_comb begin
    if (rst_n && u_dma_wr.beat_full) begin
      a_credit : assume (u_dma_wr.held < HELD_W'(OUT_BEATS));
    end
  end

  // The memory responds only to bursts whose data is complete
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      responses_owed <= '0;
    end else begin
      responses_owed <= responses_owed + OWED_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          OWED_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  always_comb begin
    if (rst_n && m_axi_bvalid) begin
      a_response_owed : assume (responses_owed != '0);
    end
  end

  // Follow the write tags by position. The h_ assertions are invariants that let the
  // induction close; each is proved with the properties.
  localparam int unsigned LEN_W = $clog2(MAX_BURST);
  localparam int unsigned TAG_BODY = MAX_OUTSTANDING - 1;

  logic [TAG_BODY-1:0][LEN_W-1:0] body_len;
  logic [MAX_OUTSTANDING-1:0][LEN_W-1:0] tag_len;
  logic [ORDER_W-1:0] open;
  logic [ORDER_W-1:0] followed_position;
  logic [ORDER_W-1:0] last_position;
  logic [3:0] tag_count;
  logic [2:0] read_ptr;
  logic [2:0] write_ptr;

  for (genvar e = 0; e < TAG_BODY; e++) begin : g_body
    assign body_len[e] = u_dma_wr.u_wtags.storage[e][LEN_W-1:0];
  end

  assign tag_count = u_dma_wr.u_wtags.count;
  assign read_ptr  = u_dma_wr.u_wtags.read_ptr;
  assign write_ptr = u_dma_wr.u_wtags.write_ptr;

  always_comb begin
    tag_len[0] = u_dma_wr.u_wtags.head_data[LEN_W-1:0];
    for (int position = 1; position < MAX_OUTSTANDING; position++) begin
      tag_len[position] = body_len[(int'(read_ptr)+position-1)%TAG_BODY];
    end
  end

  assign open = u_prop.appeared - u_prop.completed;
  assign followed_position = u_prop.followed - u_prop.completed;
  assign last_position = ORDER_W'(tag_count) - ORDER_W'(1);

  // Tags mirror the bursts whose data is still owed, in address order
  always_ff @(posedge clk) begin
    if (rst_n) begin
      h_open : assert (open <= ORDER_W'(MAX_OUTSTANDING));
      h_tag_count : assert (ORDER_W'(tag_count) == open + ORDER_W'(u_prop.aw_new));
      h_aw_waiting : assert (!u_prop.aw_waiting || m_axi_awvalid);
      h_pointers : assert (read_ptr < 3'(TAG_BODY) && write_ptr < 3'(TAG_BODY));
      h_body :
      assert ((tag_count == '0 && write_ptr == read_ptr) ||
                       (tag_count != '0 &&
                        (int'(write_ptr) + TAG_BODY - int'(read_ptr)) % TAG_BODY ==
                        (int'(tag_count) - 1) % TAG_BODY));
      h_new_tag : assert (!u_prop.aw_new || tag_len[last_position[2:0]] == m_axi_awlen[LEN_W-1:0]);
      h_new_len : assert (!m_axi_awvalid || m_axi_awlen[7:LEN_W] == '0);
      h_beat_head :
      assert (u_dma_wr.w_beat == '0 || (tag_count != '0 && u_dma_wr.w_beat <= tag_len[0]));
      if (!u_prop.following) begin
        h_idle_beats : assert (u_prop.followed_beats == '0);
      end
      if (u_prop.following) begin
        h_followed_open : assert (followed_position < open);
        h_followed_len :
        assert (tag_len[followed_position[2:0]] == u_prop.followed_len[LEN_W-1:0] &&
                                 u_prop.followed_len[7:LEN_W] == '0);
        h_followed_beats :
        assert ((followed_position == '0) ?
                                   8'(u_dma_wr.w_beat) == u_prop.followed_beats :
                                   u_prop.followed_beats == '0);
      end
    end
  end

  // Pending bursts mirror the bursts counted on the port, and the walk ends with the frame
  logic [ORDER_W-1:0] pending;

  assign pending = ORDER_W'(u_dma_wr.out_pending) + ORDER_W'(u_dma_wr.stats_pending);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      h_pending : assert (pending == u_prop.writes_open + ORDER_W'(u_prop.aw_new));
      h_pending_bound : assert (pending <= ORDER_W'(MAX_OUTSTANDING));
      h_owed : assert (responses_owed + ORDER_W'(tag_count) == pending);
      h_owed_bound : assert (responses_owed <= pending && tag_count <= 4'(MAX_OUTSTANDING));
      h_done_walk : assert (!wr.done || !u_dma_wr.walking);
      h_walk_writing : assert (!u_dma_wr.walking || u_dma_wr.stopped || u_prop.writing);
      h_active_writing : assert (!u_dma_wr.active || u_dma_wr.stopped || u_prop.writing);
      h_address_writing : assert (!u_dma_wr.aw_valid || u_dma_wr.stopped || u_prop.writing);
    end
  end

  // Check the unit
  sqb_hdr_dma_wr_prop u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick         (pick),
      .start        (wr.start),
      .stop         (wr.stop),
      .done         (wr.done),
      .idle         (wr.idle),
      .beats_held   (u_dma_wr.held != '0),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );
endmodule
