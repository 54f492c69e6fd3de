// Port ordering proof harness

module sqb_hdr_order_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue head and host control
    input logic   queue_valid,
    input frame_t queue_frame,
    input logic   enable,
    input logic   abort,
    input logic   resume,

    // Output pixels and the statistics record
    input logic out_valid,
    input out_pos_t out_pos,
    input logic [PIX_W-1:0] out_pixel,
    input logic stats_valid,
    input logic [AXI_DW-1:0] stats_data,
    input logic stats_last,

    // Memory port
    input logic m_axi_arready,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid
);
  localparam int unsigned OPEN_W = 5;
  localparam int unsigned HELD_W = $clog2(OUT_BEATS + 1);

  sqb_hdr_queue_if queue ();
  sqb_hdr_ctl_if ctl ();
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_px_if px_e0 ();
  sqb_hdr_px_if px_e1 ();
  sqb_hdr_px_if px_e2 ();
  sqb_hdr_px_if px_ref ();
  sqb_hdr_slot_if slot ();
  sqb_hdr_rd_if rd ();
  sqb_hdr_wr_if wr ();
  sqb_hdr_out_if out ();
  sqb_hdr_stats_if stats ();

  logic [AXI_AW-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic [AXI_AW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [AXI_DW-1:0] m_axi_wdata;
  logic [AXI_STRBW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [OPEN_W-1:0] reads_open;
  logic [OPEN_W-1:0] responses_owed;
  logic booted = 1'b0;

  // Drive the free inputs
  assign queue.valid = queue_valid;
  assign queue.frame = queue_frame;
  assign ctl.enable = enable;
  assign ctl.abort = abort;
  assign ctl.resume = resume;
  assign out.valid = out_valid;
  assign out.pos = out_pos;
  assign out.pixel = out_pixel;
  assign stats.valid = stats_valid;
  assign stats.data = stats_data;
  assign stats.last = stats_last;

  // Frame control and both DMA sides, with the pixel pipeline left out
  sqb_hdr_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .queue (queue),
      .ctl   (ctl),
      .cfg   (cfg),
      .px_e0 (px_e0),
      .px_e1 (px_e1),
      .px_e2 (px_e2),
      .px_ref(px_ref),
      .slot  (slot),
      .rd    (rd),
      .wr    (wr)
  );

  sqb_hdr_dma_rd u_dma_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .rd           (rd),
      .px_e0        (px_e0),
      .px_e1        (px_e1),
      .px_e2        (px_e2),
      .px_ref       (px_ref),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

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

  // The queue holds only frames that passed the push checks
  logic aligned;

  always_comb begin
    aligned = 1'b1;
    for (int s = 0; s < FRAME_STREAMS; s++) begin
      aligned = aligned && (queue_frame.base[s][3:0] == '0) && (queue_frame.stride[s][3:0] == '0);
    end
  end

  always_comb begin
    if (rst_n && queue_valid) begin
      a_width :
      assume (queue_frame.width >= DIM_W'(MIN_WIDTH) &&
                       queue_frame.width <= DIM_W'(MAX_WIDTH) && !queue_frame.width[0]);
      a_height :
      assume (queue_frame.height >= DIM_W'(MIN_HEIGHT) &&
                        queue_frame.height <= DIM_W'(MAX_HEIGHT) && !queue_frame.height[0]);
      a_exposures : assume (queue_frame.exposures != 2'd0);
      a_stats_base : assume (queue_frame.stats_base[$clog2(STATS_ALIGN)-1:0] == '0);
      a_aligned : assume (aligned);
    end
  end

  // The pipeline keeps to its credits, so a beat never arrives at a full buffer
  always_comb begin
    if (rst_n && u_dma_wr.beat_full) begin
      a_credit : assume (u_dma_wr.held < HELD_W'(OUT_BEATS));
    end
  end

  // Memory answers only bursts that it owes, reads in whole bursts and writes once their data is in
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
      responses_owed <= '0;
    end else begin
      reads_open <= reads_open + OPEN_W'(m_axi_arvalid && m_axi_arready) -
          OPEN_W'(u_dma_rd.beat_last);
      responses_owed <= responses_owed + OPEN_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast) -
          OPEN_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (m_axi_rvalid) begin
        a_read_owed : assume (reads_open != '0);
      end
      if (m_axi_bvalid) begin
        a_response_owed : assume (responses_owed != '0 && u_prop.writes_open != '0);
      end
    end
  end

  // Invariants that let the induction close; each is proved with the properties. The write DMA's
  // pending bursts are those on the port plus one address not yet taken, and each is waiting
  // either for its data or for its response.
  logic [OPEN_W-1:0] pending;

  assign pending = OPEN_W'(u_dma_wr.out_pending) + OPEN_W'(u_dma_wr.stats_pending);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      h_pending_split :
      assert (u_dma_wr.out_pending <= 4'(MAX_OUTSTANDING) &&
                             u_dma_wr.stats_pending <= 4'(MAX_OUTSTANDING));
      h_pending_bound : assert (pending <= OPEN_W'(MAX_OUTSTANDING));
      h_pending : assert (pending == u_prop.writes_open + OPEN_W'(u_dma_wr.aw_valid));
      h_owed : assert (responses_owed + OPEN_W'(u_dma_wr.wtag_count) == pending);
      h_owed_bound : assert (responses_owed <= pending);
      h_earlier : assert (u_prop.earlier_open == '0);
    end
  end

  // Check frame control and the DMA at the port
  sqb_hdr_order_prop u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (queue.valid && queue.ready),
      .finish       (ctl.done || ctl.error || ctl.abort_done),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );
endmodule
