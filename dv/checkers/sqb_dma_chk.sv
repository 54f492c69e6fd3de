// DMA checker

module sqb_dma_chk
  import sqb_pkg::*;
#(
    parameter int unsigned RD_CLIENTS = 4,
    parameter int unsigned WR_CLIENTS = 2,
    parameter int unsigned PAYLOAD_BEATS = 4
) (
    input logic clk,
    input logic rst_n,

    // Memory port
    input logic [AXI_AW-1:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [AXI_DW-1:0] m_axi_wdata,
    input logic [AXI_STRBW-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bready,
    input logic [AXI_AW-1:0] m_axi_araddr,
    input logic [7:0] m_axi_arlen,
    input logic [2:0] m_axi_arsize,
    input logic [1:0] m_axi_arburst,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,

    // Read clients, index order desc, slot, luma, weight
    input logic [RD_CLIENTS-1:0] rd_req_valid,
    input logic [RD_CLIENTS-1:0] rd_req_ready,
    input logic [RD_CLIENTS-1:0][AXI_AW-1:0] rd_req_addr,
    input logic [RD_CLIENTS-1:0][REQ_BEATS_W-1:0] rd_req_beats,
    input logic [RD_CLIENTS-1:0] rd_rsp_valid,
    input logic [RD_CLIENTS-1:0] rd_done,

    // Write clients, index order event, candidate
    input logic [WR_CLIENTS-1:0] wr_req_valid,
    input logic [WR_CLIENTS-1:0] wr_req_ready,
    input logic [WR_CLIENTS-1:0][AXI_AW-1:0] wr_req_addr,
    input logic [WR_CLIENTS-1:0][2:0] wr_req_beats,
    input logic [WR_CLIENTS-1:0] wr_done,

    // Unit state
    input logic tag_push,
    input logic tag_ready,
    input logic tag_pop,
    input logic flush,
    input logic quiesce,
    input logic axi_idle,
    input logic dma_idle,
    input logic err_valid,
    input client_e err_client
);
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned LEN_SLOTS = 16;
  localparam int unsigned REQ_COUNT_W = 16;
  localparam logic [RD_CLIENTS-1:0] RD_JOB = 4'b1100;
  localparam logic [WR_CLIENTS-1:0] WR_JOB = 2'b10;

  logic [OUTSTANDING_W-1:0] reads_out;
  logic [OUTSTANDING_W-1:0] writes_owed;
  logic [7:0] aw_len_queue[LEN_SLOTS];
  logic [3:0] aw_len_write;
  logic [3:0] aw_len_read;
  logic [7:0] w_beat;
  logic [RD_CLIENTS-1:0][REQ_COUNT_W-1:0] beats_owed;

  // Count reads accepted and not yet finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + OUTSTANDING_W'(m_axi_arvalid && m_axi_arready) -
          OUTSTANDING_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Queue write lengths and count the data bursts still owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_len_write <= '0;
      aw_len_read <= '0;
      w_beat <= '0;
      writes_owed <= '0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_len_queue[aw_len_write] <= m_axi_awlen;
        aw_len_write <= aw_len_write + 1'b1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
        if (m_axi_wlast) begin
          aw_len_read <= aw_len_read + 1'b1;
        end
      end
      writes_owed <= writes_owed + OUTSTANDING_W'(m_axi_awvalid && m_axi_awready) -
          OUTSTANDING_W'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  // Count beats accepted per read client and not yet delivered or dropped
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_client
    always_ff @(posedge clk) begin
      if (!rst_n || (RD_JOB[c] && flush)) begin
        beats_owed[c] <= '0;
      end else begin
        beats_owed[c] <= beats_owed[c] +
            ((rd_req_valid[c] && rd_req_ready[c]) ? REQ_COUNT_W'(rd_req_beats[c]) : '0) -
            REQ_COUNT_W'(rd_rsp_valid[c]);
      end
    end

    a_rd_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n || (RD_JOB[c] && flush))
        rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] &&
        $stable(
        rd_req_addr[c]
    ) && $stable(
        rd_req_beats[c]
    ));

    a_rd_req_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[c] |-> (rd_req_beats[c] != '0) && (rd_req_addr[c][3:0] == '0));

    a_rd_no_extra_beat :
    assert property (@(posedge clk) disable iff (!rst_n || (RD_JOB[c] && flush))
        rd_rsp_valid[c] |-> (beats_owed[c] != '0));

    a_rd_quiesce :
    assert property (@(posedge clk) disable iff (!rst_n) quiesce |-> !rd_req_ready[c]);
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_writer
    a_wr_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n || (WR_JOB[c] && flush))
        wr_req_valid[c] && !wr_req_ready[c] |=> wr_req_valid[c] &&
        $stable(
        wr_req_addr[c]
    ) && $stable(
        wr_req_beats[c]
    ));

    a_wr_req_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[c] |-> (wr_req_beats[c] != '0) &&
        (wr_req_beats[c] <= 3'(PAYLOAD_BEATS)) && (wr_req_addr[c][3:0] == '0));

    a_wr_quiesce :
    assert property (@(posedge clk) disable iff (!rst_n) quiesce |-> !wr_req_ready[c]);
  end

  // Address and data held until accepted
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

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

  // Legal bursts
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arlen < 8'(MAX_BURST)) && (m_axi_arsize == 3'd4) &&
      (m_axi_arburst == 2'b01) && (m_axi_araddr[3:0] == '0) &&
      ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen} < 9'd256));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen < 8'(PAYLOAD_BEATS)) && (m_axi_awsize == 3'd4) &&
      (m_axi_awburst == 2'b01) && ({1'b0, m_axi_awaddr[11:4]} + {1'b0, m_axi_awlen} < 9'd256));

  // At most eight reads outstanding, and the tag FIFO never overflows
  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= OUTSTANDING_W'(MAX_OUTSTANDING));

  a_tag_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_ready);

  a_rlast_on_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready |-> (m_axi_rlast == tag_pop));

  // Last write beat on the burst length
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> (writes_owed != '0) &&
      (m_axi_wlast == (w_beat == aw_len_queue[aw_len_read])));

  // Every accepted address has its data ready behind it
  a_aw_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) (writes_owed != '0) |-> m_axi_wvalid);

  a_writes_owed :
  assert property (@(posedge clk) disable iff (!rst_n) writes_owed <= OUTSTANDING_W'(2));

  // No valid or ready driven out of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_rready && !m_axi_bready && !(|rd_req_ready) && !(|wr_req_ready) &&
      !(|rd_done) && !(|wr_done));

  // Only job clients report errors
  a_err_client :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_valid |-> (err_client inside {CL_LUMA, CL_WEIGHT, CL_CAND}));

  // Quiesced and idle stays idle
  a_quiesce_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiesce && axi_idle |=> axi_idle || !quiesce);

  a_idle_reads :
  assert property (@(posedge clk) disable iff (!rst_n) axi_idle |-> (reads_out == '0) &&
      (writes_owed == '0) && !m_axi_arvalid && !m_axi_awvalid);

  // Flush with job traffic in flight
  c_flush_busy :
  cover property (@(posedge clk) disable iff (!rst_n) flush && !dma_idle);
endmodule
