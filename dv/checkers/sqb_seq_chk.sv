// Sequencer checker

module sqb_seq_chk
  import sqb_pkg::*;
#(
    parameter int unsigned CREDIT_W = $clog2(POST_CREDITS + 1) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input logic job_ready,
    input logic evt_valid,
    input logic evt_ready,
    input logic [29:0] evt_data,
    input logic job_start,
    input logic layer_start,
    input logic flush,
    input logic busy,
    input logic issue_valid,
    input issue_t issue_cmd,
    input logic cfg_src,
    input logic cfg_dst,
    input logic [1:0] bank_busy,
    input logic [1:0] slot_free,
    input logic loop_active,
    input logic src_busy,
    input logic [CREDIT_W-1:0] credits,
    input logic wload_valid,
    input logic wload_ready,
    input logic wload_slot,
    input logic [31:0] wload_addr,
    input logic [CHUNK_W-1:0] wload_rows,
    input logic tload_valid,
    input logic tload_ready,
    input logic tload_slot,
    input logic [THR_AW-1:0] tload_thr
);
  logic jobs_open;

  // Count accepted jobs against handed-over events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_open <= 1'b0;
    end else if (job_valid && job_ready) begin
      jobs_open <= 1'b1;
    end else if (evt_valid && evt_ready) begin
      jobs_open <= 1'b0;
    end
  end

  // Job and event handshakes
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) (job_valid && job_ready) |-> !jobs_open);
  a_event_owed :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> jobs_open);
  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (evt_valid && !evt_ready) |=> (evt_valid && $stable(
      evt_data
  )));
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_open |-> busy);

  // Clean state at every job start
  a_start_slots :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> (slot_free == 2'b11));
  a_start_banks :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> (bank_busy == 2'b00));

  // Bank rule, plane layers included
  a_bank_rule :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !bank_busy[cfg_src]);
  a_no_bank_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !(loop_active && src_busy));
  a_dst_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) layer_start |=> bank_busy[cfg_dst]);

  // Credits stay within the post pipeline
  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(POST_CREDITS));

  // Issue flags nest
  a_layer_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_valid && issue_cmd.layer_last) |-> issue_cmd.group_last);
  a_group_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_valid && issue_cmd.group_last) |-> issue_cmd.last);
  a_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (issue_valid && issue_cmd.first) |-> (issue_cmd.chunk == '0));
  a_no_issue_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !issue_valid);

  // Load requests hold until taken, except when a teardown withdraws them
  a_wload_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (wload_valid && !wload_ready) |=> (flush || (wload_valid && $stable(
      {wload_slot, wload_addr, wload_rows}
  ))));
  a_tload_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (tload_valid && !tload_ready) |=> (flush || (tload_valid && $stable(
      {tload_slot, tload_thr}
  ))));
  a_loads_paired :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wload_valid && tload_valid) |-> (wload_slot == tload_slot));
endmodule
