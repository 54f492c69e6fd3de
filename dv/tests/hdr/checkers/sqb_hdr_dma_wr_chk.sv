// HDR write DMA checker

module sqb_hdr_dma_wr_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned HELD_W = $clog2(OUT_BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Write port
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
    input logic m_axi_bready,

    // Frame control and record
    input logic start,
    input logic stop,
    input logic idle,
    input logic done,
    input logic error,
    input logic credit,
    input logic stats_valid,
    input logic stats_ready,
    input logic stats_last,

    // Unit state
    input logic [HELD_W-1:0] held,
    input logic head_ready,
    input logic head_push
);
  localparam int unsigned OWED_W = 8;
  localparam int unsigned LEN_SLOTS = 16;
  localparam int unsigned STATS_W = $clog2(STATS_BEATS + 1);

  logic [7:0] aw_len_queue[LEN_SLOTS];
  logic [3:0] aw_len_write;
  logic [3:0] aw_len_read;
  logic [7:0] w_beat;
  logic [OWED_W-1:0] data_owed;
  logic [OWED_W-1:0] responses_owed;
  logic aw_waiting;
  logic aw_new;
  logic [7:0] current_len;
  logic [STATS_W-1:0] stats_beats;
  logic stopped;
  logic reported;
  logic finished;

  // Queue write lengths as each address appears, since data may lead its address, and count
  // bursts owed data or a response
  assign aw_new = m_axi_awvalid && !aw_waiting;
  assign current_len = (data_owed != '0) ? aw_len_queue[aw_len_read] : m_axi_awlen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_waiting <= 1'b0;
      aw_len_write <= '0;
      aw_len_read <= '0;
      w_beat <= '0;
      data_owed <= '0;
      responses_owed <= '0;
    end else begin
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        aw_len_queue[aw_len_write] <= m_axi_awlen;
        aw_len_write <= aw_len_write + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
        if (m_axi_wlast) begin
          aw_len_read <= aw_len_read + 1'b1;
        end
      end
      data_owed <= data_owed + OWED_W'(aw_new) -
          OWED_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
      responses_owed <= responses_owed + OWED_W'(m_axi_awvalid && m_axi_awready) -
          OWED_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  // Track the frame
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stopped <= 1'b0;
      reported <= 1'b0;
      finished <= 1'b0;
      stats_beats <= '0;
    end else begin
      if (stop) begin
        stopped <= 1'b1;
      end
      if (error) begin
        reported <= 1'b1;
      end
      if (done) begin
        finished <= 1'b1;
      end
      if (stats_valid && stats_ready) begin
        stats_beats <= stats_beats + 1'b1;
      end
    end
  end

  // Address and data held until accepted
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Legal bursts that never cross 4 KiB
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen < 8'(MAX_BURST)) && (m_axi_awaddr[3:0] == '0) &&
      ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} < 9'd256));

  // Every burst carries exactly its beats, with wlast on the last, and once its address is
  // out its data follows without a gap
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> (m_axi_wlast == (w_beat == current_len)));

  a_w_has_address :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> (data_owed != '0) || aw_new);

  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (w_beat != '0) |-> m_axi_wvalid);

  a_data_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (data_owed != '0) |-> m_axi_wvalid);

  // The buffer never overflows
  a_buffer_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_W'(OUT_BEATS));

  a_head_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> head_ready);

  // The record is 17 beats with last on the final one
  a_stats_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_valid && stats_ready |-> (stats_last == (stats_beats == STATS_W'(STATS_BEATS - 1))));

  // No credit or record after a stop, one error and one done a frame, done only when every
  // response is in
  a_no_stats_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !stats_ready);

  a_one_error :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> !reported);

  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !finished && !reported);

  a_done_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> (responses_owed == '0) && !m_axi_awvalid);

  // A frame starts only once every write before it has its response and no beat is left
  a_start_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (responses_owed == '0) && !m_axi_awvalid && (held == '0));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (responses_owed == '0) && (data_owed == '0) && !m_axi_awvalid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);

  // Nothing driven out of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
      !done && !error && !credit);
endmodule
