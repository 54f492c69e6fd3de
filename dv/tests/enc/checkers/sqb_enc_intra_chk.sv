// Encoder intra prediction checker

module sqb_enc_intra_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,

    input logic mb_start,
    input logic nb_valid,
    input logic req_valid,
    input logic req_ready,
    input pred_kind_e req_kind,
    input logic [3:0] req_mode,
    input logic [3:0] req_block,
    input logic pred_valid,
    input logic [3:0] pred_row,
    input logic pred_last,
    input logic blk_valid,
    input logic commit_valid
);
  localparam int unsigned QUEUE = 8;
  localparam int unsigned POINTER_W = $clog2(QUEUE);

  logic open;
  logic [QUEUE-1:0][1:0] kinds;
  logic [POINTER_W:0] write_pointer;
  logic [POINTER_W:0] read_pointer;
  logic [POINTER_W:0] queued;
  logic [3:0] row;
  logic [3:0] last_row;

  assign queued = write_pointer - read_pointer;

  always_comb begin
    case (pred_kind_e'(kinds[read_pointer[POINTER_W-1:0]]))
      PRED_I16: last_row = 4'd15;
      PRED_CHROMA: last_row = 4'd7;
      default: last_row = 4'd0;
    endcase
  end

  // Track the open MB and the kind of every request until its last row
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      open <= 1'b0;
      write_pointer <= '0;
      read_pointer <= '0;
      row <= '0;
    end else begin
      if (mb_start) begin
        open <= 1'b1;
      end else if (commit_valid) begin
        open <= 1'b0;
      end
      if (req_valid && req_ready) begin
        kinds[write_pointer[POINTER_W-1:0]] <= req_kind;
        write_pointer <= write_pointer + (POINTER_W + 1)'(1);
      end
      if (pred_valid) begin
        row <= pred_last ? '0 : row + 4'd1;
        if (pred_last) begin
          read_pointer <= read_pointer + (POINTER_W + 1)'(1);
        end
      end
    end
  end

  // One MB at a time, committed once
  a_one_mb :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_start |-> !open);

  a_commit_open :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) commit_valid |-> open && !mb_start);

  a_block_open :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) blk_valid |-> open);

  // Neighbours valid from the start steps to the next start; requests only for an MB started
  a_nb_start :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) mb_start |=> !nb_valid);

  a_req_open :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      req_ready && req_valid |-> nb_valid && open);

  // Requests held until taken
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      req_valid && !req_ready |=> req_valid && $stable(
      req_kind
  ) && $stable(
      req_mode
  ) && $stable(
      req_block
  ));

  // Rows in order for a request taken: sixteen, eight or one block
  a_pred_req :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) pred_valid |-> queued != '0);

  a_pred_rows :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      pred_valid |-> pred_row == row && pred_last == (row == last_row));
endmodule
