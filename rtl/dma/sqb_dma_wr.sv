// DMA write engine

module sqb_dma_wr
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write address channel
    output logic [AXI_IDW-1:0] m_axi_awid,
    output logic [AXI_AW-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,

    // Write data channel
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,

    // Write response channel
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    // Clients in priority order
    sqb_dma_wr_if.dma evt_wr,
    sqb_dma_wr_if.dma cand_wr,

    // Teardown and soft reset
    input  logic flush,
    input  logic quiesce,
    output logic job_idle,
    output logic axi_idle,

    // Candidate write errors
    output logic err_valid,
    input logic err_ready,
    output client_e err_client,
    output logic [1:0] err_resp
);
  localparam int unsigned PAYLOAD_BEATS = 4;
  localparam int unsigned BEATS_W = 3;
  localparam int unsigned BEAT_INDEX_W = $clog2(PAYLOAD_BEATS);
  localparam int unsigned WRITES_OUTSTANDING = 8;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITES_OUTSTANDING + 1);
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  typedef struct packed {
    logic cand;
    logic [AXI_AW-1:0] addr;
    logic [BEATS_W-1:0] beats;
    logic [PAYLOAD_BEATS-1:0][AXI_DW-1:0] data;
    logic [PAYLOAD_BEATS-1:0][AXI_STRBW-1:0] strb;
  } write_t;

  logic running;
  logic evt_take;
  logic cand_take;

  logic hold_valid;
  logic hold_aw_sent;
  write_t hold;
  logic hold_drop;
  logic aw_shake;
  logic move;

  logic send_valid;
  logic [BEAT_INDEX_W-1:0] send_beat;
  logic [BEAT_INDEX_W-1:0] send_final;
  logic [PAYLOAD_BEATS-1:0][AXI_DW-1:0] send_data;
  logic [PAYLOAD_BEATS-1:0][AXI_STRBW-1:0] send_strb;
  logic w_shake;
  logic send_last;

  logic b_room;
  logic b_head_valid;
  logic b_head_cand;
  logic b_shake;
  logic [WRITE_COUNT_W-1:0] b_count;
  logic [WRITE_COUNT_W-1:0] cand_writes;

  logic event_done;
  logic candidate_done;
  logic [1:0] done_resp;

  // Leave reset before accepting work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Accept one request into the hold register, events first
  assign evt_wr.req_ready = running && !quiesce && !hold_valid;
  assign cand_wr.req_ready = running && !quiesce && !hold_valid && !flush && !evt_wr.req_valid;
  assign evt_take = evt_wr.req_valid && evt_wr.req_ready;
  assign cand_take = cand_wr.req_valid && cand_wr.req_ready;

  // Hold the payload until its address is accepted and the data stage is free
  assign m_axi_awvalid = hold_valid && !hold_aw_sent && b_room;
  assign aw_shake = m_axi_awvalid && m_axi_awready;
  assign move = hold_valid && (hold_aw_sent || aw_shake) && (!send_valid || (w_shake && send_last));

  // A flushed candidate write whose address never went out is dropped
  assign hold_drop = flush && hold_valid && hold.cand && !hold_aw_sent && !m_axi_awvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (move || hold_drop || (!aw_shake && (evt_take || cand_take))) begin
      hold_valid <= !(move || hold_drop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_aw_sent <= 1'b0;
    end else if (move || hold_drop || aw_shake || evt_take || cand_take) begin
      hold_aw_sent <= aw_shake && !(move || hold_drop);
    end
  end

  // Reset the address fields so the channel payload is known out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold.cand  <= 1'b0;
      hold.addr  <= '0;
      hold.beats <= 3'd1;
    end else if (evt_take || cand_take) begin
      hold.cand  <= !evt_take;
      hold.addr  <= evt_take ? evt_wr.req_addr : cand_wr.req_addr;
      hold.beats <= evt_take ? evt_wr.req_beats : cand_wr.req_beats;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_take || cand_take) begin
      hold.data <= evt_take ? evt_wr.req_data : cand_wr.req_data;
      hold.strb <= evt_take ? evt_wr.req_strb : cand_wr.req_strb;
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awaddr = hold.addr;
  assign m_axi_awlen = 8'(hold.beats - 1'b1);
  assign m_axi_awsize = SIZE_BEAT;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot = '0;

  // Send the data beats
  assign w_shake = send_valid && m_axi_wready;
  assign send_last = (send_beat == send_final);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
      send_beat  <= '0;
    end else if (move) begin
      send_valid <= 1'b1;
      send_beat  <= '0;
    end else if (w_shake) begin
      send_valid <= !send_last;
      send_beat  <= send_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_final <= '0;
    end else if (move) begin
      send_final <= BEAT_INDEX_W'(hold.beats - 1'b1);
    end
  end

  // Shift the payload so that the current beat is always entry 0
  always_ff @(posedge clk) begin
    if (move) begin
      send_data <= hold.data;
      send_strb <= hold.strb;
    end else if (w_shake) begin
      send_data <= {AXI_DW'(0), send_data[PAYLOAD_BEATS-1:1]};
      send_strb <= {AXI_STRBW'(0), send_strb[PAYLOAD_BEATS-1:1]};
    end
  end

  assign m_axi_wvalid = send_valid;
  assign m_axi_wdata  = send_data[0];
  assign m_axi_wstrb  = send_strb[0];
  assign m_axi_wlast  = send_last;

  // Track responses in address order
  sqb_fifo #(
      .WIDTH(1),
      .DEPTH(WRITES_OUTSTANDING)
  ) u_resp_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_shake),
      .in_ready (b_room),
      .in_data  (hold.cand),
      .out_valid(b_head_valid),
      .out_ready(b_shake),
      .out_data (b_head_cand),
      .count    (b_count)
  );

  assign b_shake = m_axi_bvalid && m_axi_bready && b_head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
    end else begin
      m_axi_bready <= !(err_valid && !err_ready) && !(b_shake && b_head_cand &&
          (m_axi_bresp != RESP_OKAY));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_writes <= '0;
    end else begin
      cand_writes <= cand_writes + WRITE_COUNT_W'(aw_shake && hold.cand) -
          WRITE_COUNT_W'(b_shake && b_head_cand);
    end
  end

  assign job_idle = !(hold_valid && hold.cand) && (cand_writes == '0);
  assign axi_idle = !hold_valid && !send_valid && (b_count == '0);

  // Complete each request in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_done <= 1'b0;
      candidate_done <= 1'b0;
    end else begin
      event_done <= b_shake && !b_head_cand;
      candidate_done <= b_shake && b_head_cand;
    end
  end

  always_ff @(posedge clk) begin
    if (b_shake) begin
      done_resp <= m_axi_bresp;
    end
  end

  assign evt_wr.done = event_done;
  assign evt_wr.done_resp = done_resp;
  assign cand_wr.done = candidate_done;
  assign cand_wr.done_resp = done_resp;

  // Report candidate write errors until the merge takes them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else if (b_shake && b_head_cand && (m_axi_bresp != RESP_OKAY) && !flush) begin
      err_valid <= 1'b1;
    end else if (err_ready) begin
      err_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_shake) begin
      err_resp <= m_axi_bresp;
    end
  end

  assign err_client = CL_CAND;

  // Single ID, so the response ID is only compared by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{m_axi_bid};
endmodule
