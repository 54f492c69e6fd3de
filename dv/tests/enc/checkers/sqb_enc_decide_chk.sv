// Encoder mode decision checker

module sqb_enc_decide_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,

    input logic mb_valid,
    input logic mb_ready,
    input logic [MB_COL_W-1:0] mb_mx,
    input logic mb_done,
    input logic coef_wr_valid,
    input logic coef_commit,
    input logic coef_space,
    input logic rec_wr_valid,
    input logic rec_wr_chroma,
    input logic [3:0] rec_wr_row,
    input logic [MB_COL_W-1:0] rec_wr_mx,
    input logic rec_commit,
    input logic rec_space,
    input logic intra_commit
);
  localparam int unsigned REC_ROWS = MB_SIZE + MB_SIZE / 2;

  logic open;
  logic [MB_COL_W-1:0] mx;
  logic [1:0] commits;
  logic [4:0] rec_rows;
  logic [4:0] next_row;

  assign next_row = rec_wr_chroma ? 5'(MB_SIZE) + 5'(rec_wr_row) : 5'(rec_wr_row);

  // Track the MB in mode decision, its coefficient commits and its reconstruction rows
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      open <= 1'b0;
      mx <= '0;
      commits <= '0;
      rec_rows <= '0;
    end else begin
      if (mb_valid && mb_ready) begin
        open <= 1'b1;
        mx <= mb_mx;
        commits <= '0;
        rec_rows <= '0;
      end else if (mb_done) begin
        open <= 1'b0;
      end
      if (coef_commit && commits != 2'd3) begin
        commits <= commits + 2'd1;
      end
      if (rec_wr_valid) begin
        rec_rows <= rec_rows + 5'd1;
      end
    end
  end

  // One MB at a time
  a_one_mb :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_ready && mb_valid |-> !open);

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_done |-> open);

  // Coefficients written and committed once per MB, into a free half
  a_coef_commit :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      coef_commit |-> open && commits == 2'd0);

  a_coef_open :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) coef_wr_valid |-> open);

  a_coef_once :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_done |-> commits == 2'd1);

  a_coef_space :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      mb_valid && mb_ready |-> coef_space);

  // Reconstruction rows in order after the coefficient commit, then the commits together
  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_wr_valid |-> open && commits == 2'd1 && next_row == rec_rows && rec_wr_mx == mx);

  a_rec_space :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_wr_valid && rec_rows == '0 |-> rec_space);

  a_rec_commit :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_commit |-> open && rec_rows == 5'(REC_ROWS) && !rec_wr_valid);

  a_commits_together :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_commit == mb_done && intra_commit == mb_done);
endmodule
