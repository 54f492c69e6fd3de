// Scratchpad invariants

module sqb_spad_chk
  import sqb_pkg::*;
#(
    parameter  int unsigned FILL_BEATS  = 64,
    localparam int unsigned FETCH_WORDS = (2 * (SEGS - 1) + 11) / 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic post_flush,
    input logic idle,
    input logic issue_valid,
    input logic [DIM_W-1:0] issue_oy,
    input logic vec_valid,
    input logic [VEC_WORDS-1:0] word_live,
    input logic [VEC_WORDS-1:0][2:0] word_sub_bank,
    input logic [FETCH_WORDS-1:0] fetch_live,
    input logic [FETCH_WORDS-1:0][LIN_W-1:0] fetch_linear,
    input logic plane_read,
    input logic [1:0] windows_ready,
    input logic walk_go,
    input logic [15:0] walk_need,
    input logic [15:0] walk_need_raw,
    input logic [15:0] walk_pass_end,
    input logic req_valid,
    input logic rsp_valid,
    input logic fill_room,
    input logic [6:0] fill_credits,
    input logic fill_write_valid,
    input logic fill_write_grant,
    input logic [LINE_W-1:0] fill_write_line,
    input logic fill_write_half,
    input logic [AXI_DW-1:0] fill_write_data,
    input logic dst_held_valid,
    input logic dst_take,
    input logic [SUB_BANKS-1:0] dst_held_enable,
    input logic [SUB_BANKS-1:0] dst_merge_pending,
    input logic src_bank,
    input logic dst_bank,
    input logic [SUB_BANKS-1:0] gather_enable,
    input logic [SUB_BANKS-1:0] dst_enable,
    input logic dst_valid,
    input logic dst_ready,
    input logic [SUB_BANKS-1:0] dst_request_enable,
    input logic dbg_req,
    input logic dbg_write,
    input logic dbg_rvalid
);
  logic [GATHER_LAT-1:0] issued;
  logic [DIM_W-1:0] last_oy;
  logic seen_issue;

  // Model the fixed gather latency
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      issued <= '0;
    end else begin
      issued <= {issued[GATHER_LAT-2:0], issue_valid};
    end
  end

  a_gather_latency :
  assert property (@(posedge clk) disable iff (!rst_n || flush) vec_valid == issued[GATHER_LAT-1]);

  // Check no sub-bank is read twice by one chunk
  for (genvar a = 0; a < VEC_WORDS; a++) begin : g_word
    for (genvar b = a + 1; b < VEC_WORDS; b++) begin : g_other
      a_chunk_sub_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          word_live[a] && word_live[b] |-> word_sub_bank[a] != word_sub_bank[b]);
    end
  end

  for (genvar a = 0; a < FETCH_WORDS; a++) begin : g_fetch
    for (genvar b = a + 1; b < FETCH_WORDS; b++) begin : g_other
      a_row_sub_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          fetch_live[a] && fetch_live[b] |-> fetch_linear[a][2:0] != fetch_linear[b][2:0]);
    end
  end

  // Check every plane finds its window complete
  a_window_ready :
  assert property (@(posedge clk) disable iff (!rst_n || flush) plane_read |-> windows_ready != '0);

  // Check every tile starts on the rows it needs
  a_walk_need :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      walk_go |-> walk_need == ((walk_need_raw < walk_pass_end) ? walk_need_raw : walk_pass_end));

  // Check the luma request drops in the cycle after a flush starts
  a_fill_flush_drop :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !req_valid);

  // Check luma beats always find room
  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) rsp_valid |-> fill_room);

  a_fill_credits :
  assert property (@(posedge clk) disable iff (!rst_n) fill_credits <= 7'(FILL_BEATS));

  // Check a refused ring write holds its quad
  a_fill_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      fill_write_valid && !fill_write_grant |=> fill_write_valid
      && $stable(
      fill_write_line
  ) && $stable(
      fill_write_half
  ) && $stable(
      fill_write_data
  ));

  // Check a held destination request waits at most one merge cycle
  a_dst_held_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      dst_held_valid && !dst_take |-> (dst_merge_pending != '0) ##1 dst_take);

  a_dst_held_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dst_held_valid && !dst_take |=> dst_held_valid && $stable(
      dst_held_enable
  ));

  // Check the destination never meets a gather read
  a_dst_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dst_enable != '0) |-> (dst_bank != src_bank) || ((dst_enable & gather_enable) == '0));

  // Check the destination handshake holds its request
  // Skip the flush that post-processing sees, because it may withdraw a request that was never
  // taken. The skid takes a request only on valid and ready, so none is half-written.
  a_dst_hold :
  assert property (@(posedge clk) disable iff (!rst_n || post_flush)
      dst_valid && !dst_ready |=> dst_valid && $stable(
      dst_request_enable
  ));

  // Check the issue stream steps rows one at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_issue <= 1'b0;
      last_oy <= '0;
    end else if (issue_valid) begin
      seen_issue <= 1'b1;
      last_oy <= issue_oy;
    end
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && seen_issue |->
      issue_oy == last_oy || issue_oy == '0 || issue_oy == last_oy + 1'b1);

  // Check debug accesses wait for an idle unit
  a_debug_idle :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req |-> idle);

  // Check a debug read of the idle unit answers in four cycles
  a_debug_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dbg_req && !dbg_write |-> ##4 dbg_rvalid);
endmodule
