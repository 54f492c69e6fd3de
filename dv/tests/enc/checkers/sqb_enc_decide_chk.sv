// Encoder mode decision checker

module sqb_enc_decide_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,

    input logic mb_valid,
    input logic mb_ready,
    input mb_pos_t mb_pos,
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
        mx <= mb_pos.mx;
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
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_ready && mb_valid |-> !open)
  else $error("decide: MB taken while another is in mode decision");
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_done |-> open)
  else $error("decide: done with no MB taken");

  // Coefficients written and committed once per MB, into a free half
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      coef_commit |-> open && commits == 2'd0)
  else $error("decide: coefficient commit %0d of one MB", commits + 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) coef_wr_valid |-> open)
  else $error("decide: coefficient row with no MB taken");
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_done |-> commits == 2'd1)
  else $error("decide: MB done after %0d coefficient commits", commits);
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      mb_valid && mb_ready |-> coef_space)
  else $error("decide: MB taken with no coefficient buffer half free");

  // Reconstruction rows in order after the coefficient commit, then the commits together
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_wr_valid |-> open && commits == 2'd1 && next_row == rec_rows && rec_wr_mx == mx)
  else $error("decide: reconstruction row %0d of column %0d where row %0d of column %0d was due",
              next_row, rec_wr_mx, rec_rows, mx);
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_wr_valid && rec_rows == '0 |-> rec_space)
  else $error("decide: reconstruction rows started with no room in the buffer");
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_commit |-> open && rec_rows == 5'(REC_ROWS) && !rec_wr_valid)
  else $error("decide: reconstruction commit after %0d rows", rec_rows);
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      rec_commit == mb_done && intra_commit == mb_done)
  else $error("decide: MB done, reconstruction commit and line store commit apart");
endmodule
