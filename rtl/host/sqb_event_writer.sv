// Event queue writer

module sqb_event_writer
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue configuration
    input logic quiesce,
    input logic [31:0] evq_base,
    input logic [12:0] evq_size,
    input logic [15:0] retry_cycles,
    input logic [15:0] frame_thresh,
    input logic frame_thresh_write,
    input logic [31:0] coal_timeout,
    input logic restart,

    // Status
    output logic [11:0] evq_prod,
    output logic stopped,
    output logic drained,
    output logic overflow,
    output logic [15:0] frame_count,
    output logic int_frame,
    output logic int_error,
    output logic int_overflow,
    output logic int_fault,
    output logic fault_valid,
    output logic [7:0] fault_index,
    output logic [2:0] fault_client,
    output logic [1:0] fault_resp,

    // Events from the sequencer
    input logic evt_valid,
    output logic evt_ready,
    input logic [29:0] evt_data,
    output logic evt_space,

    // Slot reads
    output logic slot_req_valid,
    input logic slot_req_ready,
    output logic [AXI_AW-1:0] slot_req_addr,
    output logic [REQ_BEATS_W-1:0] slot_req_beats,
    input logic slot_rsp_valid,
    input logic [AXI_DW-1:0] slot_rsp_data,
    input logic slot_done,
    input logic slot_done_err,
    input logic [1:0] slot_done_resp,

    // Event writes
    output logic write_req_valid,
    input logic write_req_ready,
    output logic [AXI_AW-1:0] write_req_addr,
    output logic [2:0] write_req_beats,
    output logic [3:0][AXI_DW-1:0] write_req_data,
    output logic [3:0][AXI_STRBW-1:0] write_req_strb,
    input logic write_done,
    input logic [1:0] write_done_resp
);
  localparam int unsigned COUNT_W = $clog2(EVT_FIFO_DEPTH + 1);
  localparam int unsigned SLOT_BYTES = WORD_BITS / 8;
  localparam int unsigned SLOTS_PER_BEAT = BEAT_BYTES / SLOT_BYTES;
  localparam logic [1:0] TYPE_JOB_ERROR = EVT_JOB_ERROR;
  localparam logic [1:0] TYPE_REJECTED = EVT_REJECTED;

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_SLOT_REQ,
    WR_SLOT_WAIT,
    WR_EVENT_REQ,
    WR_EVENT_WAIT,
    WR_RETRY,
    WR_STOPPED
  } writer_state_e;

  writer_state_e state;
  logic head_valid;
  logic head_pop;
  logic [29:0] head_data;
  logic [COUNT_W-1:0] fifo_count;
  logic [11:0] last_slot;
  logic last;
  logic [1:0] slot_word;
  logic [AXI_AW-1:0] slot_addr;
  logic slot_seen_valid;
  logic [WORD_BITS-1:0] slot_entry;
  logic [15:0] retry_count;
  logic written;
  logic frame_reload;
  logic coal_running;
  logic [31:0] coal_count;
  logic coal_expired;
  logic [1:0] handover_type;
  logic [AXI_DW-1:0] write_data;
  logic [WORD_BITS-1:0] entry;
  logic [AXI_STRBW-1:0] write_strb;

  // Queue events from the sequencer
  sqb_fifo #(
      .WIDTH(30),
      .DEPTH(EVT_FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evt_valid),
      .in_ready (evt_ready),
      .in_data  (evt_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data),
      .count    (fifo_count)
  );

  assign evt_space = (fifo_count != COUNT_W'(EVT_FIFO_DEPTH));

  // Raise the error interrupt when an error event is handed over
  assign handover_type = evt_data[EVT_TYPE_LSB+:2];
  assign int_error = evt_valid && evt_ready &&
      (handover_type == TYPE_JOB_ERROR || handover_type == TYPE_REJECTED);

  // Locate the slot
  assign last_slot = 12'(evq_size - 13'd1);
  assign last = (evq_prod == last_slot);
  assign slot_word = evq_prod[1:0];
  assign slot_addr = (evq_base + {18'd0, evq_prod, 2'd0}) & ~AXI_AW'(BEAT_BYTES - 1);
  assign slot_entry = slot_rsp_data[slot_word*WORD_BITS+:WORD_BITS];

  assign written = (state == WR_EVENT_WAIT) && write_done && (write_done_resp == RESP_OKAY);
  assign head_pop = written;

  // Step through read, check and write of each slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WR_IDLE;
      evq_prod <= '0;
      slot_req_valid <= 1'b0;
      write_req_valid <= 1'b0;
      slot_seen_valid <= 1'b0;
      overflow <= 1'b0;
      int_overflow <= 1'b0;
      int_fault <= 1'b0;
      fault_valid <= 1'b0;
      retry_count <= '0;
    end else begin
      int_overflow <= 1'b0;
      int_fault <= 1'b0;
      fault_valid <= 1'b0;
      case (state)
        WR_IDLE: begin
          if (head_valid && !quiesce) begin
            state <= WR_SLOT_REQ;
            slot_req_valid <= 1'b1;
          end
        end
        WR_SLOT_REQ: begin
          if (slot_req_ready) begin
            state <= WR_SLOT_WAIT;
            slot_req_valid <= 1'b0;
            slot_seen_valid <= 1'b0;
          end
        end
        WR_SLOT_WAIT: begin
          if (slot_rsp_valid) begin
            slot_seen_valid <= slot_entry[EVT_VALID_BIT];
          end
          if (slot_done) begin
            if (slot_done_err) begin
              state <= WR_STOPPED;
              int_fault <= 1'b1;
              fault_valid <= 1'b1;
            end else if (slot_seen_valid || (slot_rsp_valid && slot_entry[EVT_VALID_BIT])) begin
              state <= WR_RETRY;
              overflow <= 1'b1;
              int_overflow <= 1'b1;
              retry_count <= '0;
            end else begin
              state <= WR_EVENT_REQ;
              write_req_valid <= 1'b1;
              overflow <= 1'b0;
            end
          end
        end
        WR_EVENT_REQ: begin
          if (write_req_ready) begin
            state <= WR_EVENT_WAIT;
            write_req_valid <= 1'b0;
          end
        end
        WR_EVENT_WAIT: begin
          if (write_done) begin
            if (written) begin
              state <= WR_IDLE;
              evq_prod <= last ? 12'd0 : evq_prod + 12'd1;
            end else begin
              state <= WR_STOPPED;
              int_fault <= 1'b1;
              fault_valid <= 1'b1;
            end
          end
        end
        WR_RETRY: begin
          retry_count <= retry_count + 16'd1;
          if (retry_count >= retry_cycles && !quiesce) begin
            state <= WR_SLOT_REQ;
            slot_req_valid <= 1'b1;
          end
        end
        WR_STOPPED: begin
          if (restart) begin
            state <= WR_IDLE;
            evq_prod <= '0;
            overflow <= 1'b0;
          end
        end
        // The state is reset and only ever takes a listed value, so this arm is never taken.
        // It still assigns the registers that several arms share, so that synthesis leaves
        // none of them undefined.
        default: begin
          /* verilator coverage_block_off */
          state <= WR_IDLE;
          evq_prod <= '0;
          slot_req_valid <= 1'b0;
          write_req_valid <= 1'b0;
          slot_seen_valid <= 1'b0;
          overflow <= 1'b0;
          retry_count <= '0;
        end
      endcase
    end
  end

  // Record the failing access
  always_ff @(posedge clk) begin
    if ((state == WR_SLOT_WAIT && slot_done) || (state == WR_EVENT_WAIT && write_done)) begin
      fault_client <= (state == WR_SLOT_WAIT) ? CL_SLOT : CL_EVENT;
      fault_resp   <= (state == WR_SLOT_WAIT) ? slot_done_resp : write_done_resp;
    end
  end

  assign fault_index = head_data[EVT_INDEX_LSB+:8];
  assign stopped = (state == WR_STOPPED);
  assign drained = (state == WR_IDLE) && !head_valid;

  // Build the slot write
  always_comb begin
    entry = WORD_BITS'(head_data);
    entry[EVT_VALID_BIT] = 1'b1;
    entry[EVT_WRAP_BIT] = last;
  end

  always_ff @(posedge clk) begin
    if (state == WR_SLOT_WAIT && slot_done) begin
      write_req_addr <= slot_addr;
      for (int w = 0; w < SLOTS_PER_BEAT; w++) begin
        write_data[w*WORD_BITS+:WORD_BITS]   <= entry;
        write_strb[w*SLOT_BYTES+:SLOT_BYTES] <= (slot_word == 2'(w)) ? '1 : '0;
      end
    end
    if (state == WR_IDLE || state == WR_RETRY) begin
      slot_req_addr <= slot_addr;
    end
  end

  assign slot_req_beats  = REQ_BEATS_W'(1);
  assign write_req_beats = 3'd1;

  always_comb begin
    write_req_data = '0;
    write_req_strb = '0;
    write_req_data[0] = write_data;
    write_req_strb[0] = write_strb;
  end

  // Count events to the frame interrupt
  assign frame_reload = written && (frame_thresh != '0) && (frame_count <= 16'd1);
  assign coal_expired = coal_running && (coal_count >= coal_timeout);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
      int_frame <= 1'b0;
      coal_running <= 1'b0;
      coal_count <= '0;
    end else begin
      int_frame <= frame_reload || coal_expired;
      if (frame_thresh_write) begin
        frame_count  <= frame_thresh;
        coal_running <= 1'b0;
      end else if (frame_reload || coal_expired) begin
        frame_count  <= frame_thresh;
        coal_running <= 1'b0;
      end else begin
        if (written && frame_thresh != '0) begin
          frame_count <= frame_count - 16'd1;
        end
        if (written && !coal_running && coal_timeout != '0) begin
          coal_running <= 1'b1;
        end
        if (coal_running) begin
          coal_count <= coal_count + 32'd1;
        end else if (written && coal_timeout != '0) begin
          coal_count <= 32'd1;
        end
      end
    end
  end
endmodule
