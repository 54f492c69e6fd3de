// Encoder read DMA

module sqb_enc_dma_rd
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit frame,

    // Fetchers, highest priority first
    sqb_enc_rdreq_if.dma rd_win,
    sqb_enc_rdreq_if.dma rd_src,
    sqb_enc_rdreq_if.dma rd_side,

    sqb_enc_err_if.dma err,

    // Read channels of the memory port
    output logic [AXI_AW-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_IDW-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready
);
  localparam int unsigned DESTS = 3;
  localparam int unsigned DEST_WIN = 0;
  localparam int unsigned DEST_SRC = 1;
  localparam int unsigned DEST_SIDE = 2;
  localparam int unsigned OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);

  logic [DESTS-1:0] request;
  logic [DESTS-1:0] grant;
  logic blocked;
  logic issue;
  logic [1:0] issue_dest;
  logic [AXI_AW-1:0] issue_addr;
  logic [BURST_W-1:0] issue_beats;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic tag_ready;
  logic tag_valid;
  logic [1:0] tag_dest;
  logic tag_pop;
  logic beat;
  logic beat_error;
  logic error_seen;
  logic [AXI_IDW-1:0] unused_rid;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] tag_count;
  logic unused_count;

  // Stop issuing after a read error or a teardown until the next frame
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      blocked <= 1'b0;
    end else if (frame.stop || beat_error) begin
      blocked <= 1'b1;
    end
  end

  // Fixed priority: window, source, side information
  assign request = {rd_side.req_valid, rd_src.req_valid, rd_win.req_valid};
  assign issue = !blocked && (request != '0) && !m_axi_arvalid && tag_ready &&
      (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));

  always_comb begin
    grant = '0;
    if (request[DEST_WIN]) begin
      grant[DEST_WIN] = 1'b1;
    end else if (request[DEST_SRC]) begin
      grant[DEST_SRC] = 1'b1;
    end else begin
      grant[DEST_SIDE] = request[DEST_SIDE];
    end
  end

  always_comb begin
    issue_dest  = 2'(DEST_SIDE);
    issue_addr  = rd_side.req_addr;
    issue_beats = rd_side.req_beats;
    if (grant[DEST_WIN]) begin
      issue_dest  = 2'(DEST_WIN);
      issue_addr  = rd_win.req_addr;
      issue_beats = rd_win.req_beats;
    end else if (grant[DEST_SRC]) begin
      issue_dest  = 2'(DEST_SRC);
      issue_addr  = rd_src.req_addr;
      issue_beats = rd_src.req_beats;
    end
  end

  assign rd_win.req_ready  = issue && grant[DEST_WIN];
  assign rd_src.req_ready  = issue && grant[DEST_SRC];
  assign rd_side.req_ready = issue && grant[DEST_SIDE];

  // Address channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_araddr  <= '0;
      m_axi_arlen   <= '0;
    end else if (issue) begin
      m_axi_arvalid <= 1'b1;
      m_axi_araddr  <= issue_addr;
      m_axi_arlen   <= 8'(issue_beats - BURST_W'(1));
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  // Destination of each burst in flight, in order on the one ID
  sqb_fifo #(
      .WIDTH(2),
      .DEPTH(MAX_OUTSTANDING)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tag_ready),
      .in_data  (issue_dest),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_dest),
      .count    (tag_count)
  );

  assign unused_count = ^tag_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(tag_pop);
    end
  end

  // Every destination has room for its beats, so the data channel never waits
  assign m_axi_rready = rst_n;
  assign beat = m_axi_rvalid && m_axi_rready && tag_valid;
  assign tag_pop = beat && m_axi_rlast;
  assign beat_error = beat && m_axi_rresp[1];
  assign unused_rid = m_axi_rid;

  // Route beats to their destination, none after an error or a teardown
  always_comb begin
    rd_win.rsp_valid  = beat && !blocked && (tag_dest == 2'(DEST_WIN));
    rd_src.rsp_valid  = beat && !blocked && (tag_dest == 2'(DEST_SRC));
    rd_side.rsp_valid = beat && !blocked && (tag_dest == 2'(DEST_SIDE));
  end

  assign rd_win.rsp_data  = m_axi_rdata;
  assign rd_src.rsp_data  = m_axi_rdata;
  assign rd_side.rsp_data = m_axi_rdata;
  assign rd_win.rsp_last  = m_axi_rlast;
  assign rd_src.rsp_last  = m_axi_rlast;
  assign rd_side.rsp_last = m_axi_rlast;

  // Report the first error response of the frame
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      error_seen <= 1'b0;
    end else if (beat_error) begin
      error_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.error  <= 1'b0;
      err.stream <= STREAM_SIDE;
      err.resp   <= RESP_OKAY;
    end else begin
      err.error <= beat_error && !error_seen;
      if (beat_error && !error_seen) begin
        err.resp <= m_axi_rresp;
        case (tag_dest)
          2'(DEST_WIN): err.stream <= STREAM_REF;
          2'(DEST_SRC): err.stream <= STREAM_SRC;
          default: err.stream <= STREAM_SIDE;
        endcase
      end
    end
  end

  assign err.idle = (outstanding == '0) && !m_axi_arvalid;
endmodule
