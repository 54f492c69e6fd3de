// HDR frame control cover points

module sqb_hdr_ctrl_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests and state
    input logic enable,
    input logic abort,
    input logic resume,
    input logic busy,
    input logic running,
    input logic teardown,
    input logic halted,
    input logic take,
    input logic complete,
    input logic error_in,
    input logic error_valid,
    input logic read_error,
    input logic write_error,
    input logic abort_pending,

    // Frame ends
    input logic done,
    input logic error,
    input stream_e error_stream,
    input logic [1:0] error_resp,

    // Issue
    input logic issuing,
    input logic issue,
    input logic slot_flush,
    input logic flush_row,
    input logic [X_W-1:0] column,
    input logic [Y_W-1:0] row,
    input logic [READ_STREAMS-1:0] used,
    input logic [READ_STREAMS-1:0] px_valid,

    // Output credits
    input logic needs_credit,
    input logic credit_free,
    input logic [CREDIT_W-1:0] credits
);
  localparam int unsigned GAP_W = 8;
  localparam int unsigned STREAK_W = 8;
  localparam int unsigned FRAME_GAP = 32;
  localparam int unsigned STREAK = 64;

  logic [READ_STREAMS-1:0] stream_wait;
  logic credit_wait;
  logic [GAP_W-1:0] since_done;
  logic [STREAK_W-1:0] streak;

  assign stream_wait = {READ_STREAMS{issuing && !slot_flush}} & used & ~px_valid;
  assign credit_wait = issuing && needs_credit && !credit_free;

  // Count cycles since the last completion and consecutive issue cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_done <= '1;
      streak <= '0;
    end else begin
      if (done) begin
        since_done <= '0;
      end else if (since_done != '1) begin
        since_done <= since_done + 1'b1;
      end
      if (!issue) begin
        streak <= '0;
      end else if (streak != '1) begin
        streak <= streak + 1'b1;
      end
    end
  end

  // Waits of the next slot
  c_wait_e0 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_wait[STREAM_E0]);
  c_wait_e1 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_wait[STREAM_E1]);
  c_wait_e2 :
  cover property (@(posedge clk) disable iff (!rst_n) stream_wait[STREAM_E2]);
  c_wait_ref :
  cover property (@(posedge clk) disable iff (!rst_n) stream_wait[STREAM_REF]);

  // Output credits
  c_credit_wait :
  cover property (@(posedge clk) disable iff (!rst_n) credit_wait && !flush_row);
  c_credit_wait_flush_row :
  cover property (@(posedge clk) disable iff (!rst_n) credit_wait && flush_row);
  c_credit_wide_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      issue && row == Y_W'(1) && 32'(column) >= OUT_BEATS * BEAT_PIXELS &&
      credits == CREDIT_W'(OUT_BEATS));

  // Frame errors by stream and response
  c_error_e0 :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_stream == STREAM_E0);
  c_error_e1 :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_stream == STREAM_E1);
  c_error_e2 :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_stream == STREAM_E2);
  c_error_ref :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_stream == STREAM_REF);
  c_error_out :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_stream == STREAM_OUT);
  c_error_stats :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_stream == STREAM_STATS);
  c_error_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_resp == RESP_SLVERR);
  c_error_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) error && error_resp == RESP_DECERR);

  // A read error and a write error as the frame's first, in one cycle
  c_error_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      busy && !error_valid && read_error && write_error);

  // Abort in each state
  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) abort && !busy && !halted);
  c_abort_halted :
  cover property (@(posedge clk) disable iff (!rst_n) abort && !busy && halted);
  c_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) abort && running && !complete && !error_in);
  c_abort_at_complete :
  cover property (@(posedge clk) disable iff (!rst_n) abort && complete);
  c_abort_error_teardown :
  cover property (@(posedge clk) disable iff (!rst_n) abort && teardown && error_valid);
  c_abort_abort_teardown :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort && teardown && abort_pending && !error_valid);

  // Resume and enable
  c_resume_halted :
  cover property (@(posedge clk) disable iff (!rst_n) resume && !busy && halted);
  c_resume_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) resume && !halted);
  c_complete_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) complete && !enable);

  // Back-to-back frames and sustained issue
  c_frame_gap :
  cover property (@(posedge clk) disable iff (!rst_n) take && since_done < GAP_W'(FRAME_GAP));
  c_issue_streak :
  cover property (@(posedge clk) disable iff (!rst_n) streak == STREAK_W'(STREAK));
endmodule
