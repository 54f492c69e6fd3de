// Frame queue, control and interrupt invariants

module sqb_frame_queue_chk #(
    parameter int unsigned ENTRY_W = 32,
    parameter int unsigned DEPTH = 2,
    parameter int unsigned REASON_W = 4,
    parameter logic [REASON_W-1:0] REASON_OK = REASON_W'(0),
    parameter logic [REASON_W-1:0] REASON_FULL = REASON_W'(1),
    parameter int unsigned ID_W = 16,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned INT_BITS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push_request,
    input logic push_accept,
    input logic [REASON_W-1:0] push_reason,
    input logic [REASON_W-1:0] staged_reason,
    input logic [ENTRY_W-1:0] staged_entry,
    input logic take,
    input logic [LEVEL_W-1:0] level,
    input logic [DEPTH-1:0][ENTRY_W-1:0] entries,
    input logic ctrl_abort,
    input logic ctrl_resume,
    input logic [INT_BITS-1:0] int_status,
    input logic [INT_BITS-1:0] int_enable,
    input logic irq,
    input logic frame_done,
    input logic frame_error,
    input logic abort_done,
    input logic err_valid,
    input logic [15:0] done_count
);
  // Occupancy and handshakes
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH));

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> level != '0);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_accept |-> level < LEVEL_W'(DEPTH));

  a_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request && level == LEVEL_W'(DEPTH) |-> push_reason == REASON_FULL && !push_accept);

  a_push_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_request && level < LEVEL_W'(DEPTH) |-> push_reason == staged_reason &&
      push_accept == (staged_reason == REASON_OK));

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !abort_done |=> level == $past(level) + LEVEL_W'($past(push_accept)) - LEVEL_W'($past(take)));

  a_abort_empties :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |=> level == '0);

  // Entries in push order, the head first
  a_push_lands :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_accept && !abort_done |=> entries[level-LEVEL_W'(1)] == $past(staged_entry));

  a_take_shifts :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && level > LEVEL_W'(1) && !abort_done |=> entries[0] == $past(entries[1]));

  // Request pulses
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_abort |=> !ctrl_abort);

  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_resume |=> !ctrl_resume);

  a_resume_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctrl_abort && ctrl_resume));

  // Interrupts, a set winning over a clear
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  a_done_sets :
  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> int_status[0]);

  a_error_sets :
  assert property (@(posedge clk) disable iff (!rst_n) frame_error |=> int_status[1] && err_valid);

  a_refused_sets :
  assert property (@(posedge clk) disable iff (!rst_n) push_request && !push_accept |=> int_status[2]);

  a_abort_done_sets :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |=> int_status[3]);

  a_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> done_count == $past(done_count) + 16'($past(frame_done)));
endmodule
