// Host port invariants

module sqb_host_chk
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    // Register port
    input logic drain,
    input logic aw_held,
    input logic w_held,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [AXIL_DW-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,

    // Event queue
    input logic [3:0] fifo_count,
    input logic fifo_push,
    input logic fifo_pop,

    // Memory requests
    input logic desc_req_valid,
    input logic desc_req_ready,
    input logic [AXI_AW-1:0] desc_req_addr,
    input logic slot_req_valid,
    input logic slot_req_ready,
    input logic [AXI_AW-1:0] slot_req_addr,
    input logic slot_rsp_valid,
    input logic [AXI_DW-1:0] slot_rsp_data,
    input logic slot_done,
    input logic slot_done_err,
    input logic write_req_valid,
    input logic write_req_ready,
    input logic [AXI_AW-1:0] write_req_addr,
    input logic [2:0] write_req_beats,
    input logic [AXI_DW-1:0] write_req_data,
    input logic [AXI_STRBW-1:0] write_req_strb,
    input logic write_done,
    input logic [1:0] write_done_resp,

    // Event order
    input logic evt_handover,
    input logic [29:0] evt_data,
    input logic [31:0] evq_base,
    input logic [12:0] evq_size,

    // Guarded registers
    input logic busy,
    input logic [8:0] job_size,
    input logic [7:0] job_prod,
    input logic [7:0] job_fetch,
    input logic [7:0] job_cons,
    input logic [11:0] evq_prod,
    input logic evq_stopped,
    input logic [15:0] retry_cycles,
    input logic [31:0] wt_base,
    input logic [15:0] cand_thresh
);
  localparam int unsigned SLOT_BYTES = WORD_BITS / 8;
  localparam int unsigned SLOTS_PER_BEAT = BEAT_BYTES / SLOT_BYTES;
  localparam int unsigned ORDER_PTR_W = $clog2(EVT_FIFO_DEPTH);
  localparam int unsigned ORDER_COUNT_W = $clog2(EVT_FIFO_DEPTH + 1);

  logic host_rst_n;
  logic [AXI_AW-1:0] read_addr;
  logic [SLOTS_PER_BEAT-1:0] read_valid_bits;
  logic beat_seen;
  logic clear_known;
  logic write_ok;
  logic [29:0] order_queue[EVT_FIFO_DEPTH];
  logic [ORDER_PTR_W-1:0] order_head;
  logic [ORDER_PTR_W-1:0] order_tail;
  logic [ORDER_COUNT_W-1:0] order_count;
  logic order_pop;
  logic [WORD_BITS-1:0] written_word;
  logic [7:0] prod_seen;
  logic [8:0] prod_step;
  logic [9:0] jobs_posted;
  logic [AXI_AW-1:0] written_addr;
  logic [AXI_AW-1:0] written_slot;
  logic written_last;

  assign host_rst_n = rst_n && !soft_reset;

  // Check ready stays low in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !host_rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready);

  // Check the soft reset drain takes only the missing half of a held write
  a_drain_ready :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      drain |-> (s_axil_awready == (w_held && !aw_held)) &&
      (s_axil_wready == (aw_held && !w_held)) && !s_axil_arready);

  // Check responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Check memory requests hold until accepted
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      desc_req_valid && !desc_req_ready |=> desc_req_valid && $stable(
      desc_req_addr
  ));

  a_slot_stable :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      slot_req_valid && !slot_req_ready |=> slot_req_valid && $stable(
      slot_req_addr
  ));

  a_write_stable :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      write_req_valid && !write_req_ready |=> write_req_valid && $stable(
      write_req_addr
  ) && $stable(
      write_req_data
  ) && $stable(
      write_req_strb
  ));

  // Check the event queue never overflows or underflows
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!host_rst_n) fifo_count <= 4'(EVT_FIFO_DEPTH));

  a_fifo_push :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      fifo_push && !fifo_pop |-> fifo_count < 4'(EVT_FIFO_DEPTH));

  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!host_rst_n) fifo_pop |-> fifo_count != '0);

  // Track the slot beat most recently read
  always_ff @(posedge clk) begin
    if (!host_rst_n) begin
      beat_seen   <= 1'b0;
      clear_known <= 1'b0;
    end else begin
      if (slot_req_valid && slot_req_ready) begin
        beat_seen   <= 1'b0;
        clear_known <= 1'b0;
      end else if (slot_done) begin
        clear_known <= !slot_done_err && (beat_seen || slot_rsp_valid);
      end else if (write_req_valid && write_req_ready) begin
        clear_known <= 1'b0;
      end
      if (slot_rsp_valid) begin
        beat_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_req_valid && slot_req_ready) begin
      read_addr <= slot_req_addr;
    end
    if (slot_rsp_valid) begin
      for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
        read_valid_bits[w] <= slot_rsp_data[w*WORD_BITS+EVT_VALID_BIT];
      end
    end
  end

  // A write must cover exactly one slot that the last read found clear
  always_comb begin
    write_ok = 1'b0;
    for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
      if (write_req_strb == (AXI_STRBW'({SLOT_BYTES{1'b1}}) << (w * SLOT_BYTES))) begin
        write_ok = !read_valid_bits[w] && write_req_data[w*WORD_BITS+EVT_VALID_BIT];
      end
    end
  end

  // Check an event never lands on a valid slot
  a_event_write_clear :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      write_req_valid && write_req_ready |->
      clear_known && write_ok && (write_req_addr == read_addr) && (write_req_beats == 3'd1));

  // Keep handed-over events in order
  assign order_pop = write_done && (write_done_resp == RESP_OKAY);

  always_ff @(posedge clk) begin
    if (!host_rst_n) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (evt_handover) begin
        order_tail <= order_tail + 1'b1;
      end
      if (order_pop) begin
        order_head <= order_head + 1'b1;
      end
      order_count <= order_count + ORDER_COUNT_W'(evt_handover) - ORDER_COUNT_W'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (evt_handover) begin
      order_queue[order_tail] <= evt_data;
    end
  end

  // Pick the strobed word and its slot index
  always_comb begin
    written_word = '0;
    written_addr = write_req_addr;
    for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
      if (write_req_strb[w*SLOT_BYTES]) begin
        written_word = write_req_data[w*WORD_BITS+:WORD_BITS];
        written_addr = write_req_addr + AXI_AW'(w * SLOT_BYTES);
      end
    end
    written_slot = (written_addr - {evq_base[31:4], 4'd0}) >> 2;
    written_last = (written_slot == AXI_AW'(evq_size) - AXI_AW'(1));
  end

  // Check the scoreboard never overflows or underflows
  a_order_push :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      evt_handover && !order_pop |-> order_count < ORDER_COUNT_W'(EVT_FIFO_DEPTH));

  a_order_pop :
  assert property (@(posedge clk) disable iff (!host_rst_n) order_pop |-> order_count != '0);

  // Check every event is written in handover order with its valid and wrap bits
  a_event_order :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      write_req_valid && write_req_ready |->
      (order_count != '0) && (written_word[29:0] == order_queue[order_head]) &&
      written_word[EVT_VALID_BIT] && (written_word[EVT_WRAP_BIT] == written_last));
  // Check the producer and fetch indices stay inside the ring
  a_ring_indices :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      (job_size == '0) ? (job_prod == '0 && job_fetch == '0) :
      ({1'b0, job_prod} < job_size && {1'b0, job_fetch} < job_size));

  // Count the jobs posted and not yet handed over. The count stops at 0, because the unit bench
  // hands over events of jobs that it never posted.
  assign prod_step = (job_prod >= prod_seen) ? 9'(job_prod - prod_seen) :
      9'({1'b0, job_prod} + job_size - {1'b0, prod_seen});

  always_ff @(posedge clk) begin
    if (!host_rst_n) begin
      prod_seen   <= '0;
      jobs_posted <= '0;
    end else begin
      prod_seen   <= job_prod;
      jobs_posted <= jobs_posted + 10'(prod_step) - 10'(evt_handover && jobs_posted != '0);
    end
  end

  // Check the ring never holds more than JOB_SIZE - 1 jobs
  a_ring_capacity :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      job_size != '0 |-> jobs_posted < 10'(job_size));

  // Check the producer slot stays inside a running queue
  a_queue_index :
  assert property (@(posedge clk) disable iff (!host_rst_n)
      evq_size != '0 && !evq_stopped |-> {1'b0, evq_prod} < evq_size);

  a_retry_nonzero :
  assert property (@(posedge clk) disable iff (!host_rst_n) retry_cycles != '0);

  // Check a job sees one weight base and one candidate threshold
  a_settings_held :
  assert property (@(posedge clk) disable iff (!host_rst_n) busy && $past(
      busy
  ) |-> $stable(
      wt_base
  ) && $stable(
      cand_thresh
  ));
endmodule
