// Encoder frame control cover points

module sqb_enc_ctrl_cov
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame start and settings
    input logic start,
    input frame_type_e frame_type,
    input logic [DIM_W-1:0] width,
    input logic [DIM_W-1:0] height,
    input logic [7:0] slice_rows,
    input logic [MB_ROW_W:0] mb_rows,
    input logic side_enable,
    input logic done,

    // Walk
    input logic handover,
    input logic last_column,
    input logic avail_d,
    input logic wait_fetch,

    // Errors
    input logic capture,
    input stream_e error_stream,
    input logic [1:0] error_resp,
    input logic error_overflow,

    // Commands by state
    input logic abort,
    input logic resume,
    input logic idle,
    input logic running,
    input logic draining,
    input logic teardown,
    input logic aborting,
    input logic halted
);
  localparam int unsigned GAP_W = 8;
  localparam int unsigned FRAME_GAP = 64;

  logic [GAP_W-1:0] since_done;
  logic bus_error;

  assign bus_error = capture && !error_overflow;

  // Count cycles since the last completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_done <= '1;
    end else if (done) begin
      since_done <= '0;
    end else if (since_done != '1) begin
      since_done <= since_done + 1'b1;
    end
  end

  // Frame types and shapes
  c_frame_idr :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame_type == FRAME_IDR);
  c_frame_i :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame_type == FRAME_I);
  c_frame_p :
  cover property (@(posedge clk) disable iff (!rst_n) start && frame_type == FRAME_P);
  c_frame_smallest :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && width == DIM_W'(MIN_WIDTH) && height == DIM_W'(MIN_HEIGHT));
  c_frame_partial_row :
  cover property (@(posedge clk) disable iff (!rst_n) start && height[3:0] != '0);
  c_frame_slices :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && slice_rows != '0 && slice_rows < 8'(mb_rows));
  c_frame_side :
  cover property (@(posedge clk) disable iff (!rst_n) start && side_enable);
  c_frame_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) start && since_done < GAP_W'(FRAME_GAP));

  // Walk
  c_last_column_avail_d :
  cover property (@(posedge clk) disable iff (!rst_n) handover && last_column && avail_d);
  c_wait_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) wait_fetch);

  // First error of a frame by stream and response
  c_error_side :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_stream == STREAM_SIDE);
  c_error_src :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_stream == STREAM_SRC);
  c_error_ref :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_stream == STREAM_REF);
  c_error_rec :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_stream == STREAM_REC);
  c_error_out :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_stream == STREAM_OUT);
  c_error_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_resp == RESP_SLVERR);
  c_error_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) bus_error && error_resp == RESP_DECERR);
  c_error_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) capture && error_overflow);

  // Abort in each state, and resume
  c_abort_idle :
  cover property (@(posedge clk) disable iff (!rst_n) abort && idle);
  c_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) abort && running);
  c_abort_draining :
  cover property (@(posedge clk) disable iff (!rst_n) abort && draining);
  c_abort_error_teardown :
  cover property (@(posedge clk) disable iff (!rst_n) abort && teardown && !aborting);
  c_abort_halted :
  cover property (@(posedge clk) disable iff (!rst_n) abort && halted);
  c_resume_halted :
  cover property (@(posedge clk) disable iff (!rst_n) resume && halted);
endmodule
