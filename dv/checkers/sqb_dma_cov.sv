// DMA cover points

module sqb_dma_cov
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Memory port
    input logic [7:0] m_axi_arlen,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,

    // Clients
    input logic luma_req_valid,
    input logic luma_req_ready,
    input logic [AXI_AW-1:0] luma_req_addr,
    input logic [REQ_BEATS_W-1:0] luma_req_beats,
    input logic wt_req_valid,
    input logic wt_req_ready,
    input logic [AXI_AW-1:0] wt_req_addr,
    input logic [REQ_BEATS_W-1:0] wt_req_beats,
    input logic desc_done,
    input logic desc_done_err,
    input logic [1:0] desc_done_resp,
    input logic slot_done,
    input logic slot_done_err,
    input logic [1:0] slot_done_resp,
    input logic evt_done,
    input logic [1:0] evt_done_resp,

    // Teardown and job errors
    input logic flush,
    input logic dma_idle,
    input logic err_valid,
    input client_e err_client,
    input logic [1:0] err_resp
);
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;

  logic [OUTSTANDING_W-1:0] reads_out;
  logic flushing;
  logic luma_crosses;
  logic wt_crosses;

  // Count reads accepted and not yet finished
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= '0;
    end else begin
      reads_out <= reads_out + OUTSTANDING_W'(m_axi_arvalid && m_axi_arready) -
          OUTSTANDING_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Hold the teardown state from the flush until the job traffic has drained
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
    end else if (flush) begin
      flushing <= 1'b1;
    end else if (dma_idle) begin
      flushing <= 1'b0;
    end
  end

  // Requests whose beats run past a 4 KiB page
  assign luma_crosses = 32'(luma_req_addr[11:4]) + 32'(luma_req_beats) > PAGE_BEATS;
  assign wt_crosses = 32'(wt_req_addr[11:4]) + 32'(wt_req_beats) > PAGE_BEATS;

  // Bursts and outstanding reads
  c_reads_outstanding_8 :
  cover property (@(posedge clk) disable iff (!rst_n) reads_out == OUTSTANDING_W'(MAX_OUTSTANDING));
  c_read_burst_16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'(MAX_BURST - 1));
  c_split_4k_luma :
  cover property (@(posedge clk) disable iff (!rst_n)
      luma_req_valid && luma_req_ready && luma_crosses);
  c_split_4k_weight :
  cover property (@(posedge clk) disable iff (!rst_n) wt_req_valid && wt_req_ready && wt_crosses);

  // Error responses on each client
  c_desc_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_done && desc_done_err && desc_done_resp == RESP_SLVERR);
  c_desc_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      desc_done && desc_done_err && desc_done_resp == RESP_DECERR);
  c_slot_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot_done && slot_done_err && slot_done_resp == RESP_SLVERR);
  c_slot_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      slot_done && slot_done_err && slot_done_resp == RESP_DECERR);
  c_luma_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_client == CL_LUMA && err_resp == RESP_SLVERR);
  c_luma_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_client == CL_LUMA && err_resp == RESP_DECERR);
  c_weight_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_client == CL_WEIGHT && err_resp == RESP_SLVERR);
  c_weight_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_client == CL_WEIGHT && err_resp == RESP_DECERR);
  c_event_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) evt_done && evt_done_resp == RESP_SLVERR);
  c_event_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) evt_done && evt_done_resp == RESP_DECERR);
  c_cand_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_client == CL_CAND && err_resp == RESP_SLVERR);
  c_cand_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_valid && err_client == CL_CAND && err_resp == RESP_DECERR);

  // An error response that arrives while a teardown drains the job traffic. The flush follows
  // the error that starts an error teardown, so these are errors met during an abort teardown.
  c_read_error_in_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      flushing && m_axi_rvalid && m_axi_rready && m_axi_rresp != RESP_OKAY);
  c_write_error_in_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      flushing && m_axi_bvalid && m_axi_bready && m_axi_bresp != RESP_OKAY);
endmodule
