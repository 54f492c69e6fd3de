// Event writer proof harness

module sqb_event_formal
  import sqb_pkg::*;
#(
    parameter int unsigned SLOTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Register values
    input logic quiesce,
    input logic [31:0] evq_base,
    input logic [12:0] evq_size,
    input logic [15:0] retry_cycles,
    input logic [15:0] frame_thresh,
    input logic frame_thresh_write,
    input logic [31:0] coal_timeout,
    input logic restart,

    // Events from the sequencer
    input logic evt_valid,
    input logic [29:0] evt_data,

    // Firmware clears of slot valid bits
    input logic [SLOTS-1:0] slot_clear,

    // DMA responses
    input logic slot_req_ready,
    input logic slot_rsp_valid,
    input logic [AXI_DW-1:0] slot_rsp_free,
    input logic slot_done,
    input logic slot_done_err,
    input logic [1:0] slot_done_resp,
    input logic write_req_ready,
    input logic write_done,
    input logic [1:0] write_done_resp
);
  localparam int unsigned SLOT_BYTES = WORD_BITS / 8;
  localparam int unsigned SLOTS_PER_BEAT = BEAT_BYTES / SLOT_BYTES;
  localparam int unsigned SEQ_W = 4;

  logic evt_ready;
  logic evt_space;
  logic [11:0] evq_prod;
  logic stopped;
  logic drained;
  logic overflow;
  logic [15:0] frame_count;
  logic int_frame;
  logic int_error;
  logic int_overflow;
  logic int_fault;
  logic fault_valid;
  logic [7:0] fault_index;
  logic [2:0] fault_client;
  logic [1:0] fault_resp;
  logic slot_req_valid;
  logic [AXI_AW-1:0] slot_req_addr;
  logic [REQ_BEATS_W-1:0] slot_req_beats;
  logic [AXI_DW-1:0] slot_rsp_data;
  logic write_req_valid;
  logic [AXI_AW-1:0] write_req_addr;
  logic [2:0] write_req_beats;
  logic [3:0][AXI_DW-1:0] write_req_data;
  logic [3:0][AXI_STRBW-1:0] write_req_strb;

  sqb_event_writer u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .quiesce           (quiesce),
      .evq_base          (evq_base),
      .evq_size          (evq_size),
      .retry_cycles      (retry_cycles),
      .frame_thresh      (frame_thresh),
      .frame_thresh_write(frame_thresh_write),
      .coal_timeout      (coal_timeout),
      .restart           (restart),
      .evq_prod          (evq_prod),
      .stopped           (stopped),
      .drained           (drained),
      .overflow          (overflow),
      .frame_count       (frame_count),
      .int_frame         (int_frame),
      .int_error         (int_error),
      .int_overflow      (int_overflow),
      .int_fault         (int_fault),
      .fault_valid       (fault_valid),
      .fault_index       (fault_index),
      .fault_client      (fault_client),
      .fault_resp        (fault_resp),
      .evt_valid         (evt_valid),
      .evt_ready         (evt_ready),
      .evt_data          (evt_data),
      .evt_space         (evt_space),
      .slot_req_valid    (slot_req_valid),
      .slot_req_ready    (slot_req_ready),
      .slot_req_addr     (slot_req_addr),
      .slot_req_beats    (slot_req_beats),
      .slot_rsp_valid    (slot_rsp_valid),
      .slot_rsp_data     (slot_rsp_data),
      .slot_done         (slot_done),
      .slot_done_err     (slot_done_err),
      .slot_done_resp    (slot_done_resp),
      .write_req_valid   (write_req_valid),
      .write_req_ready   (write_req_ready),
      .write_req_addr    (write_req_addr),
      .write_req_beats   (write_req_beats),
      .write_req_data    (write_req_data),
      .write_req_strb    (write_req_strb),
      .write_done        (write_done),
      .write_done_resp   (write_done_resp)
  );

  // Queue memory and what the writer has learned of it
  logic [SLOTS-1:0] slot_valid = '0;
  logic [SLOTS-1:0] read_clear = '0;
  logic booted = 1'b0;

  // Outstanding DMA transfers
  logic read_open;
  logic read_beat_seen;
  logic [31:0] read_first;
  logic write_open;

  // Event order
  logic [SEQ_W-1:0] in_seq;
  logic [SEQ_W-1:0] out_seq;
  logic [31:0] base_q;
  logic [12:0] size_q;

  // Write target
  logic [31:0] write_first;
  logic [31:0] write_slot;
  logic [WORD_BITS-1:0] write_word;
  logic write_one_slot;
  logic write_take;
  logic [31:0] rsp_first;

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end


  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end

  // Hold the queue placement and size, within the small memory
  always_ff @(posedge clk) begin
    base_q <= evq_base;
    size_q <= evq_size;
  end

  always_comb begin
    a_base_aligned : assume (evq_base[3:0] == '0);
    a_size_range : assume (evq_size >= 13'd1 && evq_size <= 13'(SLOTS));
    if (booted) begin
      a_base_stable : assume (evq_base == base_q);
      a_size_stable : assume (evq_size == size_q);
    end
  end

  // Slot index of the first word of a beat
  assign rsp_first = (read_first - evq_base) >> 2;

  // Serve slot reads from the memory, one beat per request
  always_comb begin
    slot_rsp_data = slot_rsp_free;
    for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
      if (rsp_first + 32'(w) < 32'(SLOTS)) begin
        slot_rsp_data[w*WORD_BITS+EVT_VALID_BIT] = slot_valid[rsp_first+32'(w)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      read_beat_seen <= 1'b0;
    end else begin
      if (slot_req_valid && slot_req_ready) begin
        read_open <= 1'b1;
        read_beat_seen <= 1'b0;
        read_first <= slot_req_addr;
      end else if (slot_done) begin
        read_open <= 1'b0;
      end
      if (slot_rsp_valid) begin
        read_beat_seen <= 1'b1;
      end
    end
  end

  // Accept writes only with a request open, and complete each once
  assign write_take = write_req_valid && write_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else if (write_take) begin
      write_open <= 1'b1;
    end else if (write_done) begin
      write_open <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      a_rsp_open : assume (!slot_rsp_valid || (read_open && !read_beat_seen));
      a_done_open : assume (!slot_done || read_open);
      a_done_beat : assume (!slot_done || slot_done_err || read_beat_seen || slot_rsp_valid);
      a_done_resp : assume (!slot_done || (slot_done_err == (slot_done_resp[1] == 1'b1)));
      a_write_done_open : assume (!write_done || write_open);
      a_req_hold : assume (!(read_open && slot_req_valid));
    end
  end

  // Firmware must clear the whole queue before a restart
  always_comb begin
    if (rst_n) begin
      a_restart_clear : assume (!restart || slot_valid == '0);
    end
  end

  // Decode the slot of a write from its address and strobes
  assign write_first = (write_req_addr - evq_base) >> 2;

  always_comb begin
    write_one_slot = 1'b0;
    write_slot = write_first;
    write_word = write_req_data[0][WORD_BITS-1:0];
    for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
      if (write_req_strb[0] == (AXI_STRBW'({SLOT_BYTES{1'b1}}) << (w * SLOT_BYTES))) begin
        write_one_slot = 1'b1;
        write_slot = write_first + 32'(w);
        write_word = write_req_data[0][w*WORD_BITS+:WORD_BITS];
      end
    end
  end

  // Update the memory: firmware clears, the writer sets, the writer reads
  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (write_take && write_slot == 32'(i)) begin
        slot_valid[i] <= 1'b1;
        read_clear[i] <= 1'b0;
      end else begin
        if (slot_clear[i]) begin
          slot_valid[i] <= 1'b0;
        end
        if (rst_n && slot_rsp_valid && read_open) begin
          for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
            if (rsp_first + 32'(w) == 32'(i) && !slot_valid[i]) begin
              read_clear[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Tag each handed-over event with its order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_seq  <= '0;
      out_seq <= '0;
    end else begin
      if (evt_valid && evt_ready) begin
        in_seq <= in_seq + 1'b1;
      end
      if (write_done && write_done_resp == RESP_OKAY) begin
        out_seq <= out_seq + 1'b1;
      end
    end
  end

  always_comb begin
    a_event_tag : assume (evt_data[SEQ_W-1:0] == in_seq);
  end

  // Never overwrite a valid slot
  always_ff @(posedge clk) begin
    if (rst_n && write_take) begin
      p_single_beat : assert (write_req_beats == 3'd1 && write_one_slot);
      p_in_queue : assert (write_slot < 32'(evq_size));
      p_slot_clear : assert (!slot_valid[write_slot[$clog2(SLOTS)-1:0]]);
      p_slot_read_clear : assert (read_clear[write_slot[$clog2(SLOTS)-1:0]]);
      p_entry_valid : assert (write_word[EVT_VALID_BIT]);
      p_entry_wrap : assert (write_word[EVT_WRAP_BIT] == (write_slot == 32'(evq_size) - 1));
    end
  end

  // Write every handed-over event once and in order
  always_ff @(posedge clk) begin
    if (rst_n && write_take) begin
      p_event_order : assert (write_word[SEQ_W-1:0] == out_seq);
      p_event_owed : assert (out_seq != in_seq);
    end
  end

  // Reach a write after a full queue
  logic overflow_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_seen <= 1'b0;
    end else if (overflow) begin
      overflow_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_write_after_full : cover (write_take && overflow_seen);
      c_wrap : cover (write_take && write_word[EVT_WRAP_BIT] && evq_size == 13'd3);
    end
  end
endmodule
