// Sequencer

module sqb_seq
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_job_if.seq job,
    sqb_ctrl_if.seq ctrl,
    sqb_tbl_rd_if.client opc_rd,
    sqb_layer_if.seq layer,
    sqb_issue_if.seq issue,
    sqb_wload_if.seq wload,
    sqb_wload_if.seq tload,
    sqb_dma_err_if.seq dma_err
);
  localparam int unsigned CREDIT_W = $clog2(POST_CREDITS + 1) + 1;

  // Decode handshake
  logic decode_start;
  logic decode_clear;
  logic [OPC_BITS-1:0] decode_entry;
  logic [OPC_AW-1:0] decode_index;
  logic [2:0] decode_reader_k;
  logic decode_first;
  logic [31:0] decode_wt_base;
  logic decode_busy;
  logic decode_done;
  layer_t decode_cfg;
  reject_e decode_reason;

  // Contexts and slots
  layer_t current_cfg;
  layer_t next_cfg;
  job_ctx_t job_ctx;
  logic current_valid;
  logic next_ready;
  logic context_shift;
  logic slots_clear;
  logic slots_hold;
  logic [1:0] slot_ok;
  // Slot, bank and credit state is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] slot_free;
  logic [1:0] bank_busy;

  // Loop
  logic loop_stop;
  logic src_busy;
  logic loop_active;
  logic [STALL_CAUSES-1:0] loop_stall;
  logic [CREDIT_W-1:0] credits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_valid;
  issue_t issue_cmd;

  assign layer.cfg   = current_cfg;
  assign layer.job   = job_ctx;
  assign issue.valid = issue_valid;
  assign issue.cmd   = issue_cmd;

  sqb_seq_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job            (job),
      .ctrl           (ctrl),
      .opc_rd         (opc_rd),
      .dma_err        (dma_err),
      .cfg            (current_cfg),
      .job_ctx        (job_ctx),
      .job_start      (layer.job_start),
      .layer_start    (layer.layer_start),
      .flush          (layer.flush),
      .cand_restore   (layer.cand_restore),
      .frame_close    (layer.frame_close),
      .spad_idle      (layer.spad_idle),
      .wbuf_idle      (layer.wbuf_idle),
      .array_idle     (layer.array_idle),
      .post_idle      (layer.post_idle),
      .dma_idle       (layer.dma_idle),
      .cand_count     (layer.cand_count),
      .cand_trunc     (layer.cand_trunc),
      .decode_start   (decode_start),
      .decode_clear   (decode_clear),
      .decode_entry   (decode_entry),
      .decode_index   (decode_index),
      .decode_reader_k(decode_reader_k),
      .decode_first   (decode_first),
      .decode_wt_base (decode_wt_base),
      .decode_busy    (decode_busy),
      .decode_done    (decode_done),
      .decode_cfg     (decode_cfg),
      .decode_reason  (decode_reason),
      .context_shift  (context_shift),
      .current_valid  (current_valid),
      .next_cfg       (next_cfg),
      .next_ready     (next_ready),
      .slots_clear    (slots_clear),
      .slots_hold     (slots_hold),
      .loop_stop      (loop_stop),
      .src_busy       (src_busy),
      .issue_valid    (issue_valid),
      .issue_cmd      (issue_cmd),
      .loop_stall     (loop_stall),
      .bank_busy      (bank_busy)
  );

  sqb_seq_decode u_decode (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (decode_start),
      .clear      (decode_clear),
      .entry      (decode_entry),
      .entry_index(decode_index),
      .reader_k   (decode_reader_k),
      .first      (decode_first),
      .frame_w    (job_ctx.width),
      .frame_h    (job_ctx.height),
      .prev_dst   (current_cfg.dst),
      .prev_cout  (current_cfg.cout),
      .prev_w     (current_cfg.out_w),
      .prev_h     (current_cfg.out_h),
      .prev_pitch (current_cfg.out_pitch),
      .wt_base    (decode_wt_base),
      .busy       (decode_busy),
      .done       (decode_done),
      .cfg        (decode_cfg),
      .reason     (decode_reason)
  );

  sqb_seq_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (slots_clear),
      .hold         (slots_hold),
      .layer_start  (context_shift),
      .current_cfg  (current_cfg),
      .current_valid(current_valid),
      .next_cfg     (next_cfg),
      .next_valid   (next_ready),
      .issue_valid  (issue_valid),
      .issue_cmd    (issue_cmd),
      .wload        (wload),
      .tload        (tload),
      .slot_ok      (slot_ok),
      .slot_free    (slot_free)
  );

  sqb_seq_loop u_loop (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_start  (layer.job_start),
      .layer_start(layer.layer_start),
      .stop       (loop_stop),
      .cfg        (current_cfg),
      .slot_ok    (slot_ok),
      .spad_ready (layer.spad_ready),
      .luma_rows  (layer.luma_rows),
      .credit_ret (layer.credit_ret),
      .src_busy   (src_busy),
      .issue_valid(issue_valid),
      .issue_cmd  (issue_cmd),
      .active     (loop_active),
      .stall      (loop_stall),
      .credits    (credits)
  );
endmodule
