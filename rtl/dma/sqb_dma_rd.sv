// DMA read engine

module sqb_dma_rd
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read address channel
    output logic [AXI_IDW-1:0] m_axi_arid,
    output logic [AXI_AW-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic m_axi_arvalid,
    input logic m_axi_arready,

    // Read data channel
    input logic [AXI_IDW-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // Clients in priority order
    sqb_dma_rd_if.dma desc_rd,
    sqb_dma_rd_if.dma slot_rd,
    sqb_dma_rd_if.dma luma_rd,
    sqb_dma_rd_if.dma wt_rd,

    // Teardown and soft reset
    input  logic flush,
    input  logic quiesce,
    output logic job_idle,
    output logic axi_idle,

    // Job client errors
    output logic err_valid,
    output client_e err_client,
    output logic [1:0] err_resp
);
  localparam int unsigned CLIENTS = 4;
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned RD_DESC = 0;
  localparam int unsigned RD_SLOT = 1;
  localparam int unsigned RD_LUMA = 2;
  localparam int unsigned RD_WEIGHT = 3;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_AW - BEAT_SHIFT;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned LEN_W = $clog2(MAX_BURST);
  localparam int unsigned TAG_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [CLIENTS-1:0] JOB_CLIENTS = 4'b1100;
  localparam logic [2:0] SIZE_BEAT = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0] len;
    logic request_last;
  } tag_t;

  logic running;

  logic [CLIENTS-1:0] req_valid;
  logic [CLIENTS-1:0] req_ready;
  logic [CLIENTS-1:0][AXI_AW-1:0] req_addr;
  logic [CLIENTS-1:0][REQ_BEATS_W-1:0] req_beats;

  logic [CLIENTS-1:0] split_valid;
  logic [CLIENTS-1:0][BEAT_ADDR_W-1:0] split_addr;
  logic [CLIENTS-1:0][REQ_BEATS_W-1:0] split_left;
  logic [CLIENTS-1:0][PAGE_W:0] split_page;
  logic [CLIENTS-1:0][BURST_W-1:0] split_burst;
  logic [CLIENTS-1:0] split_final;
  logic [CLIENTS-1:0] split_wait;
  logic [CLIENTS-1:0] pending;
  logic [CLIENTS-1:0] eligible;
  logic [CLIENTS-1:0] grant;
  logic issue_open;
  logic any_grant;
  logic [CLIENT_W-1:0] grant_client;
  logic [BEAT_ADDR_W-1:0] grant_addr;
  logic [BURST_W-1:0] grant_burst;
  logic grant_final;

  logic ar_valid;
  logic [AXI_AW-1:0] ar_addr;
  logic [LEN_W-1:0] ar_len;

  tag_t tag_in;
  tag_t head;
  logic tag_in_ready;
  logic tag_out_valid;
  logic [TAG_COUNT_W-1:0] tag_count;
  logic [TAG_COUNT_W-1:0] job_bursts;

  logic beat;
  logic beat_end;
  logic beat_bad;
  logic head_job;
  logic head_drop;
  logic [LEN_W-1:0] beat_count;
  logic burst_bad;
  logic [CLIENTS-1:0] request_err;
  logic [CLIENTS-1:0][1:0] request_resp;

  logic [AXI_DW-1:0] rsp_data;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS-1:0] done;
  logic [CLIENTS-1:0] done_err;
  logic [CLIENTS-1:0][1:0] done_resp;

  // Client ports to arrays
  assign req_valid[RD_DESC] = desc_rd.req_valid;
  assign req_valid[RD_SLOT] = slot_rd.req_valid;
  assign req_valid[RD_LUMA] = luma_rd.req_valid;
  assign req_valid[RD_WEIGHT] = wt_rd.req_valid;
  assign req_addr[RD_DESC] = desc_rd.req_addr;
  assign req_addr[RD_SLOT] = slot_rd.req_addr;
  assign req_addr[RD_LUMA] = luma_rd.req_addr;
  assign req_addr[RD_WEIGHT] = wt_rd.req_addr;
  assign req_beats[RD_DESC] = desc_rd.req_beats;
  assign req_beats[RD_SLOT] = slot_rd.req_beats;
  assign req_beats[RD_LUMA] = luma_rd.req_beats;
  assign req_beats[RD_WEIGHT] = wt_rd.req_beats;

  assign desc_rd.req_ready = req_ready[RD_DESC];
  assign slot_rd.req_ready = req_ready[RD_SLOT];
  assign luma_rd.req_ready = req_ready[RD_LUMA];
  assign wt_rd.req_ready = req_ready[RD_WEIGHT];

  assign desc_rd.rsp_valid = rsp_valid[RD_DESC];
  assign slot_rd.rsp_valid = rsp_valid[RD_SLOT];
  assign luma_rd.rsp_valid = rsp_valid[RD_LUMA];
  assign wt_rd.rsp_valid = rsp_valid[RD_WEIGHT];
  assign desc_rd.rsp_data = rsp_data;
  assign slot_rd.rsp_data = rsp_data;
  assign luma_rd.rsp_data = rsp_data;
  assign wt_rd.rsp_data = rsp_data;

  assign desc_rd.done = done[RD_DESC];
  assign slot_rd.done = done[RD_SLOT];
  assign luma_rd.done = done[RD_LUMA];
  assign wt_rd.done = done[RD_WEIGHT];
  assign desc_rd.done_err = done_err[RD_DESC];
  assign slot_rd.done_err = done_err[RD_SLOT];
  assign luma_rd.done_err = done_err[RD_LUMA];
  assign wt_rd.done_err = done_err[RD_WEIGHT];
  assign desc_rd.done_resp = done_resp[RD_DESC];
  assign slot_rd.done_resp = done_resp[RD_SLOT];
  assign luma_rd.done_resp = done_resp[RD_LUMA];
  assign wt_rd.done_resp = done_resp[RD_WEIGHT];

  // Leave reset before accepting work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Burst split per client
  for (genvar c = 0; c < CLIENTS; c++) begin : g_split
    logic take;
    logic [PAGE_W:0] first_page;
    logic [BURST_W-1:0] first_cap;
    logic [REQ_BEATS_W-1:0] next_left;
    logic [PAGE_W:0] next_page;
    logic [BURST_W-1:0] next_cap;

    assign pending[c] = split_valid[c] && !(JOB_CLIENTS[c] && flush);
    assign eligible[c] = pending[c] && !split_wait[c];
    assign req_ready[c] = running && !quiesce && !split_valid[c] && !(JOB_CLIENTS[c] && flush);
    assign take = req_valid[c] && req_ready[c];

    // Size the first burst from the request
    assign first_page = (PAGE_W + 1)'(PAGE_BEATS) - {1'b0, req_addr[c][BEAT_SHIFT+:PAGE_W]};
    assign first_cap = (first_page < (PAGE_W + 1)'(MAX_BURST)) ? BURST_W'(first_page) :
        BURST_W'(MAX_BURST);

    // Step past the granted burst, and size the next one a cycle later from flops
    assign next_left = split_left[c] - REQ_BEATS_W'(split_burst[c]);
    assign next_page = (split_page[c] == (PAGE_W + 1)'(split_burst[c])) ? (PAGE_W + 1)'(PAGE_BEATS) :
        split_page[c] - (PAGE_W + 1)'(split_burst[c]);
    assign next_cap = (split_page[c] < (PAGE_W + 1)'(MAX_BURST)) ? BURST_W'(split_page[c]) :
        BURST_W'(MAX_BURST);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        split_valid[c] <= 1'b0;
      end else if ((JOB_CLIENTS[c] && flush) || take || (grant[c] && split_final[c])) begin
        // A request is never taken while its client is flushed
        split_valid[c] <= take;
      end
    end

    // Hold the client out for one cycle after each burst while its next size settles. A
    // waiting client still blocks lower ones, so the priority order of bursts is kept.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        split_wait[c] <= 1'b0;
      end else begin
        split_wait[c] <= grant[c] && !split_final[c];
      end
    end

    always_ff @(posedge clk) begin
      if (take || grant[c]) begin
        split_addr[c] <= take ? req_addr[c][AXI_AW-1:BEAT_SHIFT] :
            split_addr[c] + BEAT_ADDR_W'(split_burst[c]);
        split_left[c] <= take ? req_beats[c] : next_left;
        split_page[c] <= take ? first_page : next_page;
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        split_burst[c] <= (req_beats[c] < REQ_BEATS_W'(first_cap)) ? BURST_W'(req_beats[c]) :
            first_cap;
        split_final[c] <= (req_beats[c] <= REQ_BEATS_W'(first_cap));
      end else if (split_wait[c]) begin
        split_burst[c] <= (split_left[c] < REQ_BEATS_W'(next_cap)) ? BURST_W'(split_left[c]) :
            next_cap;
        split_final[c] <= (split_left[c] <= REQ_BEATS_W'(next_cap));
      end
    end
  end

  // Grant one burst per cycle by fixed priority
  assign issue_open = running && !quiesce && tag_in_ready && (!ar_valid || m_axi_arready);

  always_comb begin
    grant = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (eligible[c] && issue_open && !(|(pending & CLIENTS'((1 << c) - 1)))) begin
        grant[c] = 1'b1;
      end
    end
  end

  assign any_grant = |grant;

  always_comb begin
    grant_client = '0;
    grant_addr   = '0;
    grant_burst  = '0;
    grant_final  = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        grant_client = CLIENT_W'(c);
        grant_addr   = split_addr[c];
        grant_burst  = split_burst[c];
        grant_final  = split_final[c];
      end
    end
  end

  // Address channel register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (any_grant) begin
      ar_valid <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_addr <= '0;
      ar_len  <= '0;
    end else if (any_grant) begin
      ar_addr <= {grant_addr, BEAT_SHIFT'(0)};
      ar_len  <= LEN_W'(grant_burst - 1'b1);
    end
  end

  assign m_axi_arid = '0;
  assign m_axi_araddr = ar_addr;
  assign m_axi_arlen = 8'(ar_len);
  assign m_axi_arsize = SIZE_BEAT;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot = '0;
  assign m_axi_arvalid = ar_valid;

  // Record each issued burst
  assign tag_in.client = grant_client;
  assign tag_in.len = LEN_W'(grant_burst - 1'b1);
  assign tag_in.request_last = grant_final;

  sqb_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (any_grant),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_out_valid),
      .out_ready(beat_end),
      .out_data (head),
      .count    (tag_count)
  );

  // Count job bursts in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_bursts <= '0;
    end else begin
      job_bursts <= job_bursts + TAG_COUNT_W'(any_grant && JOB_CLIENTS[grant_client]) -
          TAG_COUNT_W'(beat_end && head_job);
    end
  end

  assign job_idle = !split_valid[RD_LUMA] && !split_valid[RD_WEIGHT] && (job_bursts == '0);
  assign axi_idle = (tag_count == '0) && !ar_valid;

  // Classify the returning beat
  assign beat = m_axi_rvalid && m_axi_rready && tag_out_valid;
  assign beat_end = beat && (beat_count == head.len);
  assign beat_bad = (m_axi_rresp != RESP_OKAY);
  assign head_job = JOB_CLIENTS[head.client];
  assign head_drop = head_job && flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
      beat_count <= '0;
      burst_bad <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
      if (beat) begin
        beat_count <= beat_end ? '0 : beat_count + 1'b1;
        burst_bad  <= !beat_end && (burst_bad || beat_bad);
      end
    end
  end

  // Deliver beats and completions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
      done <= '0;
      request_err <= '0;
      err_valid <= 1'b0;
    end else begin
      rsp_valid <= '0;
      done <= '0;
      err_valid <= 1'b0;
      if (beat) begin
        if (!burst_bad && !beat_bad && !head_drop) begin
          rsp_valid[head.client] <= 1'b1;
        end
        if (beat_bad && !request_err[head.client]) begin
          request_err[head.client] <= 1'b1;
        end
        if (beat_bad && !burst_bad && head_job && !flush) begin
          err_valid <= 1'b1;
        end
        if (beat_end && head.request_last) begin
          done[head.client] <= !head_drop;
          request_err[head.client] <= 1'b0;
        end
      end
      if (flush) begin
        request_err[RD_LUMA]   <= 1'b0;
        request_err[RD_WEIGHT] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      rsp_data <= m_axi_rdata;
      if (beat_bad && !request_err[head.client]) begin
        request_resp[head.client] <= m_axi_rresp;
      end
      if (beat_bad && !burst_bad) begin
        err_client <= client_e'({1'b0, head.client});
        err_resp   <= m_axi_rresp;
      end
      if (beat_end && head.request_last) begin
        done_err[head.client] <= request_err[head.client] || beat_bad;
        done_resp[head.client] <= request_err[head.client] ? request_resp[head.client] :
            m_axi_rresp;
      end
    end
  end

  // Bursts end on the tag's beat count, so the response ID and last flag are
  // only compared by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_inputs = ^{m_axi_rid, m_axi_rlast};
endmodule
