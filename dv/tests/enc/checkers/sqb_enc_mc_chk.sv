// Encoder motion compensation checker

module sqb_enc_mc_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic frame_start,

    input logic cmd_valid,
    input logic cmd_ready,
    input logic cmd_chroma,
    input mv_t cmd_mv,
    input logic [MB_COL_W-1:0] cmd_mx,
    input logic [MB_ROW_W-1:0] cmd_my,
    input logic pred_valid,
    input logic [3:0] pred_row,
    input logic pred_last
);
  localparam int unsigned QUEUE = 8;
  localparam int unsigned POINTER_W = $clog2(QUEUE);

  logic [QUEUE-1:0] kinds;
  logic [POINTER_W:0] write_pointer;
  logic [POINTER_W:0] read_pointer;
  logic [POINTER_W:0] queued;
  logic [3:0] row;
  logic head_chroma;

  assign queued = write_pointer - read_pointer;
  assign head_chroma = kinds[read_pointer[POINTER_W-1:0]];

  // Note the kind of every command taken until its last row
  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      write_pointer <= '0;
      read_pointer <= '0;
      row <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        kinds[write_pointer[POINTER_W-1:0]] <= cmd_chroma;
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

  // Commands held until taken
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_chroma
  ) && $stable(
      cmd_mv
  ) && $stable(
      cmd_mx
  ) && $stable(
      cmd_my
  ));

  // Vectors inside the window's reach
  a_cmd_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_mv.x >= MV_W'(REACH_X_MIN) && cmd_mv.x <= MV_W'(REACH_X_MAX) &&
      cmd_mv.y >= MV_W'(REACH_Y_MIN) && cmd_mv.y <= MV_W'(REACH_Y_MAX));

  // Rows in order for a command taken, sixteen luma or eight chroma, last on the last
  a_pred_cmd :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) pred_valid |-> queued != '0);

  a_pred_rows :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start)
      pred_valid |-> pred_row == row && pred_last == (row == (head_chroma ? 4'd7 : 4'd15)));

  a_cmd_depth :
  assert property (@(posedge clk) disable iff (!rst_n || frame_start) queued <= (POINTER_W + 1)'(4));
endmodule
