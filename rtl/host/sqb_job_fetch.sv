// Job ring fetch

module sqb_job_fetch
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring configuration
    input logic enable,
    input logic quiesce,
    input logic [31:0] job_base,
    input logic [8:0] job_size,
    input logic [7:0] job_prod,
    output logic [7:0] job_cons,
    output logic [7:0] job_fetch,

    // Descriptor reads
    output logic desc_req_valid,
    input logic desc_req_ready,
    output logic [AXI_AW-1:0] desc_req_addr,
    output logic [REQ_BEATS_W-1:0] desc_req_beats,
    input logic desc_rsp_valid,
    input logic [AXI_DW-1:0] desc_rsp_data,
    input logic desc_done,
    input logic desc_done_err,
    input logic [1:0] desc_done_resp,

    // Sequencer side
    output logic job_valid,
    input  logic job_ready,
    output job_t job,
    input  logic handover
);
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;
  localparam logic [7:0] LAST_TABLE_ENTRY = 8'(OPC_ENTRIES - 1);
  localparam int unsigned CAND_ALIGN_BITS = $clog2(CAND_BYTES);

  logic [7:0] last_index;
  logic [7:0] fetch_next;
  logic [7:0] request_index;
  logic in_flight;
  logic beat_index;
  logic [DESC_BEATS-1:0][AXI_DW-1:0] beats;
  logic done_q;
  logic done_err_q;
  logic [1:0] done_resp_q;
  desc_t desc;
  desc_fault_e fault;
  logic start_read;

  // Advance ring indices
  assign last_index = 8'(job_size - 9'd1);
  assign fetch_next = (job_fetch == last_index) ? 8'd0 : job_fetch + 8'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_cons <= '0;
    end else if (handover) begin
      job_cons <= (job_cons == last_index) ? 8'd0 : job_cons + 8'd1;
    end
  end

  // Read a descriptor only when one is posted and the buffer is free
  assign start_read = enable && !quiesce && (job_fetch != job_prod) && !in_flight && !job_valid &&
      !done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_req_valid <= 1'b0;
      job_fetch <= '0;
      in_flight <= 1'b0;
    end else begin
      if (desc_req_valid && desc_req_ready) begin
        desc_req_valid <= 1'b0;
      end else if (start_read) begin
        desc_req_valid <= 1'b1;
        in_flight <= 1'b1;
        job_fetch <= fetch_next;
      end
      if (desc_done) begin
        in_flight <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_read && !desc_req_valid) begin
      desc_req_addr <= job_base + {19'd0, job_fetch, 5'd0};
      request_index <= job_fetch;
    end
  end

  assign desc_req_beats = REQ_BEATS_W'(DESC_BEATS);

  // Collect descriptor beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= 1'b0;
    end else if (desc_req_valid && desc_req_ready) begin
      beat_index <= 1'b0;
    end else if (desc_rsp_valid) begin
      beat_index <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_req_valid && desc_req_ready) begin
      beats <= '0;
    end else if (desc_rsp_valid) begin
      beats[beat_index] <= desc_rsp_data;
    end
  end

  // Check the descriptor one cycle after the read completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= desc_done && in_flight;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_done) begin
      done_err_q  <= desc_done_err;
      done_resp_q <= desc_done_resp;
    end
  end

  assign desc = unpack_desc(beats);

  always_comb begin
    if (desc.width == 16'd0 || desc.width > 16'(MAX_WIDTH)) begin
      fault = DESC_WIDTH;
    end else if (desc.height == 16'd0 || desc.height > 16'(MAX_HEIGHT)) begin
      fault = DESC_HEIGHT;
    end else if (desc.table_start > LAST_TABLE_ENTRY) begin
      fault = DESC_TABLE_START;
    end else if (desc.cand_base[CAND_ALIGN_BITS-1:0] != '0) begin
      fault = DESC_CAND_ALIGN;
    end else begin
      fault = DESC_OK;
    end
  end

  // Hold one job for the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (done_q) begin
      job_valid <= 1'b1;
    end else if (job_ready) begin
      job_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      job.desc <= desc;
      job.index <= request_index;
      job.read_err <= done_err_q;
      job.resp <= done_err_q ? done_resp_q : RESP_OKAY;
      job.fault <= done_err_q ? DESC_OK : fault;
    end
  end
endmodule
