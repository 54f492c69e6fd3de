// Host port cover points

module sqb_host_cov
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    // Register port
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic s_axil_arvalid,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic irq,

    // Unit state
    input logic [3:0] fifo_count,
    input logic busy,
    input logic quiesce,

    // Memory requests
    input logic desc_req_valid,
    input logic desc_req_ready,
    input logic slot_req_valid,
    input logic slot_req_ready,
    input logic slot_rsp_valid,
    input logic [AXI_DW-1:0] slot_rsp_data,
    input logic slot_done,
    input logic slot_done_err,
    input logic write_req_valid,
    input logic write_req_ready,
    input logic [AXI_AW-1:0] write_req_addr,
    input logic [AXI_DW-1:0] write_req_data,
    input logic [AXI_STRBW-1:0] write_req_strb,
    input logic write_done,
    input logic [1:0] write_done_resp,
    input logic [31:0] evq_base,
    input logic [12:0] evq_size,
    input logic [8:0] job_size
);
  localparam int unsigned SLOT_BYTES = WORD_BITS / 8;
  localparam int unsigned SLOTS_PER_BEAT = BEAT_BYTES / SLOT_BYTES;

  logic host_rst_n;
  logic soft_reset_q;
  logic irq_q;
  logic quiesce_q;
  logic [AXIL_AW-1:0] write_addr;
  logic [AXIL_DW-1:0] write_data;
  logic [INT_BITS-1:0] int_enable;
  logic [11:0] producer;
  logic [1:0] lane;
  logic slot_found_valid;
  logic fault;
  logic waiting_full;
  logic retried;
  logic stopped;
  logic after_fault;
  logic write_accept;
  logic write_refused;
  logic written_wrap;
  logic written_first;
  logic address_held;
  logic data_held;

  assign host_rst_n = rst_n && !soft_reset;
  assign lane = producer[1:0];
  assign slot_found_valid = slot_rsp_data[32'(lane)*WORD_BITS+EVT_VALID_BIT];
  assign fault = (slot_done && slot_done_err) || (write_done && write_done_resp != RESP_OKAY);
  assign write_accept = write_req_valid && write_req_ready;
  assign write_refused = s_axil_bvalid && s_axil_bready && (s_axil_bresp == RESP_SLVERR);

  // Pick the wrap bit of the strobed slot
  always_comb begin
    written_wrap = 1'b0;
    for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
      if (write_req_strb[w*SLOT_BYTES]) begin
        written_wrap = write_req_data[w*WORD_BITS+EVT_WRAP_BIT];
      end
    end
    written_first = (write_req_addr == {evq_base[31:4], 4'd0}) && write_req_strb[0];
  end

  // Follow register writes to INT_ENABLE
  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data <= s_axil_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (!host_rst_n) begin
      int_enable <= '0;
    end else if (s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_OKAY &&
                 write_addr == REG_INT_ENABLE) begin
      int_enable <= write_data[INT_BITS-1:0];
    end
  end

  // Follow the producer index, which restarts at slot 0 after a fault
  always_ff @(posedge clk) begin
    if (!host_rst_n) begin
      producer <= '0;
      waiting_full <= 1'b0;
      retried <= 1'b0;
      stopped <= 1'b0;
      after_fault <= 1'b0;
    end else begin
      if (fault) begin
        producer <= '0;
      end else if (write_done && write_done_resp == RESP_OKAY) begin
        producer <= (13'(producer) == evq_size - 13'd1) ? '0 : producer + 1'b1;
      end
      if (fault) begin
        waiting_full <= 1'b0;
      end else if (slot_rsp_valid) begin
        waiting_full <= slot_found_valid;
      end
      if (slot_rsp_valid && slot_found_valid) begin
        retried <= 1'b1;
      end else if (write_accept || fault) begin
        retried <= 1'b0;
      end
      if (fault) begin
        stopped <= 1'b1;
        after_fault <= 1'b1;
      end else begin
        if (slot_req_valid && slot_req_ready) begin
          stopped <= 1'b0;
        end
        if (write_accept) begin
          after_fault <= 1'b0;
        end
      end
    end
  end

  // Follow the halves of a register write taken in different cycles
  always_ff @(posedge clk) begin
    if (!host_rst_n) begin
      address_held <= 1'b0;
      data_held <= 1'b0;
    end else begin
      if (s_axil_wvalid && s_axil_wready) begin
        address_held <= 1'b0;
      end else if (s_axil_awvalid && s_axil_awready) begin
        address_held <= !data_held;
      end
      if (s_axil_awvalid && s_axil_awready) begin
        data_held <= 1'b0;
      end else if (s_axil_wvalid && s_axil_wready) begin
        data_held <= !address_held;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_reset_q <= 1'b0;
      irq_q <= 1'b0;
      quiesce_q <= 1'b0;
    end else begin
      soft_reset_q <= soft_reset;
      irq_q <= irq;
      quiesce_q <= quiesce;
    end
  end

  // Event queue
  c_evq_wrap :
  cover property (@(posedge clk) disable iff (!host_rst_n) write_accept && written_wrap);
  c_evq_overflow :
  cover property (@(posedge clk) disable iff (!host_rst_n) slot_rsp_valid && slot_found_valid);
  c_evq_retry_write :
  cover property (@(posedge clk) disable iff (!host_rst_n) write_accept && retried);
  c_evq_restart :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_accept && after_fault && written_first);
  c_event_fifo_full :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      fifo_count == 4'(EVT_FIFO_DEPTH));

  // The coalescing timeout fires while the writer waits on a valid slot. With only the frame
  // interrupt enabled and no event written while waiting, the timer is its only source.
  c_coal_timeout_full :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      irq && !irq_q && waiting_full && int_enable == INT_BITS'(1 << INT_FRAME));

  // Descriptor prefetch during a job
  c_desc_prefetch :
  cover property (@(posedge clk) disable iff (!host_rst_n) desc_req_valid && desc_req_ready && busy);

  // Register port errors
  c_axil_write_slverr :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_SLVERR);
  c_axil_read_slverr :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      s_axil_rvalid && s_axil_rready && s_axil_rresp == RESP_SLVERR);

  // Refused register writes
  c_guard_ctrl :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_CTRL);
  c_guard_job_base :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_JOB_BASE);
  c_guard_job_size :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_JOB_SIZE);
  c_guard_job_prod :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_JOB_PROD);
  c_guard_job_prod_full :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_JOB_PROD && {1'b0, write_data[7:0]} < job_size);
  c_guard_evq_base :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_EVQ_BASE);
  c_guard_evq_size :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_EVQ_SIZE);
  c_guard_retry :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_RETRY);
  c_guard_wt_base :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_WT_BASE);
  c_guard_cand_thresh :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      write_refused && write_addr == REG_CAND_THRESH);

  // Soft reset with the event writer stopped or waiting
  c_soft_reset_evq_stopped :
  cover property (@(posedge clk) disable iff (!host_rst_n) quiesce && !quiesce_q && stopped);
  c_soft_reset_evq_full :
  cover property (@(posedge clk) disable iff (!host_rst_n) quiesce && !quiesce_q && waiting_full);

  // A split register write completed while the soft reset drains the port
  c_soft_reset_drain_address_first :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      quiesce && address_held && s_axil_wvalid && s_axil_wready);
  c_soft_reset_drain_data_first :
  cover property (@(posedge clk) disable iff (!host_rst_n)
      quiesce && data_held && s_axil_awvalid && s_axil_awready);

  // Register access in the first cycle after the soft reset pulse
  c_axil_after_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n)
      soft_reset_q && !soft_reset && (s_axil_awvalid || s_axil_arvalid));
endmodule
