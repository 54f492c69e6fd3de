// Luma ring fill

module sqb_luma_fill
  import sqb_pkg::*;
#(
    parameter int unsigned FILL_BEATS = 64,
    localparam int unsigned CREDIT_W = $clog2(FILL_BEATS + 1),
    localparam int unsigned SEQ_W = 16,
    localparam int unsigned QUAD_WORDS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_t cfg,
    input job_ctx_t job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [SEQ_W:0] release_limit,
    input logic release_all,
    output logic req_valid,
    input logic req_ready,
    output logic [AXI_AW-1:0] req_addr,
    output logic [REQ_BEATS_W-1:0] req_beats,
    input logic rsp_valid,
    input logic [AXI_DW-1:0] rsp_data,
    output logic write_valid,
    output logic write_half,
    output logic [LINE_W-1:0] write_line,
    output logic [QUAD_WORDS-1:0][WORD_BITS-1:0] write_data,
    input logic write_grant,
    output logic [SEQ_W-1:0] rows_done,
    output logic busy
);
  localparam int unsigned BURST_BEATS = MAX_BURST;
  localparam int unsigned SPAN_W = DIM_W + 1;
  localparam int unsigned BEAT_W = SPAN_W - 4 + 1;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_ROW,
    REQ_PIECE
  } req_state_e;

  // Request side
  logic clear;
  req_state_e req_state;
  logic [SEQ_W-1:0] req_seq;
  logic [DIM_W-1:0] req_row;
  logic [GRP_W-1:0] req_pass;
  logic [31:0] req_row_addr;
  logic [BEAT_W-1:0] req_left;
  logic [CREDIT_W-1:0] credits;
  logic [BEAT_W-1:0] piece;
  logic [BEAT_W-1:0] req_row_beats;
  logic room;
  logic req_accept;

  // Beat buffer
  // The credit count keeps the buffer from filling; the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_out_valid;
  logic fifo_pop;
  logic [AXI_DW-1:0] fifo_head;
  logic [CREDIT_W-1:0] fifo_count;
  logic fifo_empty;
  logic popped;
  logic fifo_rst_n;

  // Quad emitter
  logic emit_active;
  logic [DIM_W-1:0] emit_row;
  logic [GRP_W-1:0] emit_pass;
  logic [31:0] emit_row_addr;
  logic [4:0] emit_slot;
  logic [LIN_W-1:0] emit_slot_base;
  logic [DIM_W-1:0] emit_quad;
  logic [DIM_W-1:0] last_quad;
  logic [BEAT_W-1:0] emit_span;
  logic [3:0] emit_offset;
  logic emit_have;
  logic [AXI_DW-1:0] emit_low;
  logic write_room;
  logic emit_step;
  logic emit_load;
  logic emit_last;
  logic need_next;
  logic [2*AXI_DW-1:0] pair;
  logic [AXI_DW-1:0] quad;
  logic [LIN_W-1:0] quad_linear;

  // Ring write stage
  localparam int unsigned WRITE_W = 1 + 1 + LINE_W + QUAD_WORDS * WORD_BITS;
  localparam int unsigned QUEUE_DEPTH = 2;
  logic write_last;
  logic [WRITE_W-1:0] emit_write;
  logic [QUEUE_DEPTH-1:0][WRITE_W-1:0] queue;
  logic queue_in;
  logic queue_out;
  logic [1:0] queue_count;

  // Size the bursts of a row
  assign req_row_beats = BEAT_W'((SPAN_W'(req_row_addr[3:0]) + SPAN_W'(cfg.in_w) - SPAN_W'(1)) >> 4)
      + BEAT_W'(1);
  assign piece = (req_left > BEAT_W'(BURST_BEATS)) ? BEAT_W'(BURST_BEATS) : req_left;
  assign room = release_all || ({1'b0, req_seq} < release_limit);
  assign req_valid = (req_state == REQ_PIECE) && (credits >= CREDIT_W'(piece)) && !clear;
  assign req_beats = REQ_BEATS_W'(piece);
  assign req_accept = req_valid && req_ready;

  // Clear the request side from a local flop
  // A reset or flush reaches the requests one cycle late, which is harmless because the DMA
  // ignores luma requests during a flush and the core reset lasts several cycles. The late clear
  // keeps the core reset and flush fan-out off the request address and length paths.
  always_ff @(posedge clk) begin
    clear <= !rst_n || flush;
  end

  // Walk rows of every channel-group pass
  // A start wins over the late clear, so a layer may begin in the cycle after a flush ends.
  always_ff @(posedge clk) begin
    if (start) begin
      req_state <= (cfg.mode == MODE_PLANE) ? REQ_ROW : REQ_IDLE;
      req_seq <= '0;
      req_row <= '0;
      req_pass <= '0;
      req_row_addr <= job.frame_base;
    end else if (clear) begin
      req_state <= REQ_IDLE;
      req_seq <= '0;
      req_row <= '0;
      req_pass <= '0;
      req_row_addr <= '0;
      req_addr <= '0;
      req_left <= '0;
    end else begin
      if (req_state == REQ_ROW) begin
        if (room) begin
          req_state <= REQ_PIECE;
          req_addr  <= {req_row_addr[31:4], 4'd0};
          req_left  <= req_row_beats;
        end
      end else if (req_state == REQ_PIECE) begin
        if (req_accept) begin
          req_addr <= req_addr + AXI_AW'({piece, 4'd0});
          req_left <= req_left - piece;
          if (req_left == piece) begin
            req_seq <= req_seq + SEQ_W'(1);
            if (req_row == cfg.in_h - DIM_W'(1)) begin
              req_row <= '0;
              req_pass <= req_pass + GRP_W'(1);
              req_row_addr <= job.frame_base;
              req_state <= (req_pass == cfg.groups - GRP_W'(1)) ? REQ_IDLE : REQ_ROW;
            end else begin
              req_row <= req_row + DIM_W'(1);
              req_row_addr <= req_row_addr + job.line_stride;
              req_state <= REQ_ROW;
            end
          end
        end
      end else begin
        req_state <= REQ_IDLE;
        req_addr  <= '0;
        req_left  <= '0;
      end
    end
  end

  // Count buffer room for every beat asked for
  // A popped beat returns its credit a cycle late, which keeps the wide fan-out of the pop
  // off the credit adder.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      popped  <= 1'b0;
      credits <= CREDIT_W'(FILL_BEATS);
    end else begin
      popped  <= fifo_pop;
      credits <= credits + CREDIT_W'(popped) - (req_accept ? CREDIT_W'(piece) : '0);
    end
  end

  assign fifo_rst_n = rst_n && !flush;

  // Beats go through the RAM, so the response data reaches no flop of the head
  sqb_ram_fifo #(
      .WIDTH (AXI_DW),
      .DEPTH (FILL_BEATS),
      .BYPASS(1'b0)
  ) u_beats (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_valid (rsp_valid),
      .in_ready (fifo_in_ready),
      .in_data  (rsp_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  assign fifo_empty  = (fifo_count == '0);

  // Shape the row being emitted
  // The span of a row is registered a cycle after its address moves. It is read only once the
  // first beat of the row is held, which is never in the row's first cycle.
  assign emit_offset = emit_row_addr[3:0];

  always_ff @(posedge clk) begin
    last_quad <= ((cfg.in_w + DIM_W'(15)) >> 4) - DIM_W'(1);
    emit_span <= BEAT_W'((SPAN_W'(emit_offset) + SPAN_W'(cfg.in_w) - SPAN_W'(1)) >> 4);
  end

  assign emit_last = (emit_quad == last_quad);
  assign need_next = BEAT_W'(emit_quad) < emit_span;

  // Pick the step: load the first beat, or form a quad
  always_comb begin
    emit_load = 1'b0;
    emit_step = 1'b0;
    fifo_pop  = 1'b0;
    if (emit_active && write_room) begin
      if (emit_offset == '0) begin
        emit_step = fifo_out_valid;
        fifo_pop  = fifo_out_valid;
      end else if (!emit_have) begin
        emit_load = fifo_out_valid;
        fifo_pop  = fifo_out_valid;
      end else if (need_next) begin
        emit_step = fifo_out_valid;
        fifo_pop  = fifo_out_valid;
      end else begin
        emit_step = 1'b1;
      end
    end
  end

  // Shift the row so byte 0 lands in column 0
  assign pair = (emit_have && need_next) ? {fifo_head, emit_low} : {{AXI_DW{1'b0}}, emit_low};
  assign quad = (emit_offset == '0) ? fifo_head : AXI_DW'(pair >> {emit_offset, 3'd0});
  assign quad_linear = emit_slot_base + LIN_W'({emit_quad, 2'd0});

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      emit_active <= 1'b0;
      emit_row <= '0;
      emit_pass <= '0;
      emit_row_addr <= '0;
      emit_slot <= '0;
      emit_slot_base <= '0;
      emit_quad <= '0;
      emit_have <= 1'b0;
      if (start) begin
        emit_active   <= (cfg.mode == MODE_PLANE);
        emit_row_addr <= job.frame_base;
      end
    end else begin
      if (emit_load) begin
        emit_have <= 1'b1;
      end
      if (emit_step) begin
        emit_quad <= emit_quad + DIM_W'(1);
        if (emit_last) begin
          emit_quad <= '0;
          emit_have <= 1'b0;
          emit_slot <= emit_slot + 5'd1;
          emit_slot_base <= (emit_slot == 5'd31) ? '0 : emit_slot_base + LIN_W'(cfg.ring_pitch);
          if (emit_row == cfg.in_h - DIM_W'(1)) begin
            emit_row <= '0;
            emit_pass <= emit_pass + GRP_W'(1);
            emit_row_addr <= job.frame_base;
            emit_active <= (emit_pass != cfg.groups - GRP_W'(1));
          end else begin
            emit_row <= emit_row + DIM_W'(1);
            emit_row_addr <= emit_row_addr + job.line_stride;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      emit_low <= fifo_head;
    end
  end

  // Queue quads for the ring write
  // The free entry is loaded whenever there is room, and the step and the grant move only the
  // pointers, so neither decision reaches the enables of the wide entries. A refused grant
  // stalls the emitter a cycle later.
  assign emit_write = {emit_last, quad_linear[2], map_line(quad_linear), quad};
  assign write_room = (queue_count != 2'(QUEUE_DEPTH));
  assign write_valid = (queue_count != '0);
  assign {write_last, write_half, write_line, write_data} = queue[queue_out];

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      queue_in <= 1'b0;
      queue_out <= 1'b0;
      queue_count <= '0;
    end else begin
      if (emit_step) begin
        queue_in <= !queue_in;
      end
      if (write_grant) begin
        queue_out <= !queue_out;
      end
      queue_count <= queue_count + 2'(emit_step) - 2'(write_grant);
    end
  end

  always_ff @(posedge clk) begin
    if (write_room) begin
      queue[queue_in] <= emit_write;
    end
  end

  // Count rows complete in the ring
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      rows_done <= '0;
    end else if (write_valid && write_grant && write_last) begin
      rows_done <= rows_done + SEQ_W'(1);
    end
  end

  assign busy = (req_state != REQ_IDLE) || (credits != CREDIT_W'(FILL_BEATS)) || emit_active
      || write_valid || !fifo_empty;
endmodule
