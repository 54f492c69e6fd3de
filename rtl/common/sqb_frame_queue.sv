// Frame queue, control pulses, interrupts and frame results of a register block

module sqb_frame_queue #(
    parameter int unsigned ENTRY_W = 32,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned REASON_W = 4,
    parameter logic [REASON_W-1:0] REASON_OK = REASON_W'(0),
    parameter logic [REASON_W-1:0] REASON_FULL = REASON_W'(1),
    parameter int unsigned ERROR_W = 8,
    parameter int unsigned ID_W = 16,
    parameter int unsigned DATA_W = 32,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned INT_BITS = 4
) (
    input logic clk,
    input logic rst_n,

    // Pushes of the staged frame
    input  logic                push_request,
    input  logic [REASON_W-1:0] staged_reason,
    input  logic [    ID_W-1:0] staged_id,
    input  logic [ ENTRY_W-1:0] staged_entry,
    output logic [REASON_W-1:0] push_status_reason,
    output logic [    ID_W-1:0] push_status_id,

    // Queue towards frame control
    input  logic                            take,
    output logic [LEVEL_W-1:0]              level,
    output logic [  DEPTH-1:0][ENTRY_W-1:0] entries,

    // Register writes
    input  logic                ctrl_write,
    input  logic                int_enable_write,
    input  logic                int_status_write,
    input  logic [  DATA_W-1:0] write_data,
    output logic                ctrl_enable,
    output logic                ctrl_abort,
    output logic                ctrl_resume,
    output logic [INT_BITS-1:0] int_status,
    output logic [INT_BITS-1:0] int_enable,
    output logic                irq,

    // Frame events and their results
    input  logic               frame_done,
    input  logic               frame_error,
    input  logic               abort_done,
    input  logic [ERROR_W-1:0] error_info,
    input  logic [   ID_W-1:0] error_id,
    input  logic [   ID_W-1:0] done_frame_id,
    output logic               err_valid,
    output logic [ERROR_W-1:0] err_info,
    output logic [   ID_W-1:0] err_id,
    output logic [   ID_W-1:0] done_id,
    output logic [       15:0] done_count
);
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_RESUME = 2;
  localparam int unsigned INT_FRAME_DONE = 0;
  localparam int unsigned INT_FRAME_ERROR = 1;
  localparam int unsigned INT_PUSH_REFUSED = 2;
  localparam int unsigned INT_ABORT_DONE = 3;

  logic [REASON_W-1:0] push_reason;
  logic push_accept;
  logic [LEVEL_W-1:0] tail;
  logic [DEPTH-1:0][ENTRY_W-1:0] shifted;
  logic [INT_BITS-1:0] int_set;
  logic [INT_BITS-1:0] int_clear;

  // Check a push against the level before a take in the same cycle
  assign push_reason = (level == LEVEL_W'(DEPTH)) ? REASON_FULL : staged_reason;
  assign push_accept = push_request && (push_reason == REASON_OK);

  // Count entries, emptied when an abort completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
    end else if (abort_done) begin
      level <= '0;
    end else begin
      level <= level + LEVEL_W'(push_accept) - LEVEL_W'(take);
    end
  end

  // Shift on a take, then write the new entry behind the remaining ones
  assign tail = level - LEVEL_W'(take);

  if (DEPTH > 1) begin : g_shift
    assign shifted = take ? {entries[DEPTH-1], entries[DEPTH-1:1]} : entries;
  end else begin : g_single
    assign shifted = entries;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push_accept && (tail == LEVEL_W'(slot))) begin
        entries[slot] <= staged_entry;
      end else begin
        entries[slot] <= shifted[slot];
      end
    end
  end

  // Record the outcome of every push
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_status_reason <= REASON_OK;
      push_status_id <= '0;
    end else if (push_request) begin
      push_status_reason <= push_reason;
      push_status_id <= staged_id;
    end
  end

  // Hold the enable, pulse abort and resume for one cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_abort  <= 1'b0;
      ctrl_resume <= 1'b0;
      int_enable  <= '0;
    end else begin
      ctrl_abort  <= 1'b0;
      ctrl_resume <= 1'b0;
      if (ctrl_write) begin
        ctrl_enable <= write_data[CTRL_ENABLE];
        ctrl_abort  <= write_data[CTRL_ABORT];
        ctrl_resume <= write_data[CTRL_RESUME] && !write_data[CTRL_ABORT];
      end
      if (int_enable_write) begin
        int_enable <= write_data[INT_BITS-1:0];
      end
    end
  end

  // Set interrupt status bits, a set winning over a clear in the same cycle
  assign int_set[INT_FRAME_DONE] = frame_done;
  assign int_set[INT_FRAME_ERROR] = frame_error;
  assign int_set[INT_PUSH_REFUSED] = push_request && (push_reason != REASON_OK);
  assign int_set[INT_ABORT_DONE] = abort_done;
  assign int_clear = int_status_write ? write_data[INT_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status <= '0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
    end
  end

  assign irq = |(int_status & int_enable);

  // Capture the first error of a frame and count completed frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_info <= '0;
      err_id <= '0;
      done_id <= '0;
      done_count <= '0;
    end else begin
      if (frame_error) begin
        err_valid <= 1'b1;
        err_info <= error_info;
        err_id <= error_id;
      end
      if (frame_done) begin
        done_id <= done_frame_id;
        done_count <= done_count + 16'd1;
      end
    end
  end
endmodule
