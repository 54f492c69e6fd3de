// Window invariants

module sqb_hdr_window_chk
  import sqb_hdr_pkg::*;
#(
    parameter int unsigned LATENCY = 5
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [DIM_W-1:0] width,
    input logic [DIM_W-1:0] height,
    input logic tone_valid,
    input logic [X_W-1:0] tone_x,
    input logic [Y_W-1:0] tone_y,
    input logic win_valid,
    input logic [X_W-1:0] win_x,
    input logic [Y_W-1:0] win_y,
    input logic [LINE_BUFFERS-1:0] read_request,
    input logic [LINE_BUFFERS-1:0] write_request
);
  localparam int unsigned EDGE = 2;

  logic [LATENCY-1:0] slot_valid;
  logic [LATENCY-1:0] slot_emit;
  logic [X_W-1:0] slot_x[LATENCY];
  logic [Y_W-1:0] slot_y[LATENCY];
  logic [31:0] emitted;
  logic [31:0] frame_pixels;

  // Model the slot pipeline
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      slot_valid <= '0;
    end else begin
      slot_valid <= {slot_valid[LATENCY-2:0], tone_valid};
    end
    slot_emit <= {slot_emit[LATENCY-2:0], tone_x >= X_W'(EDGE) && tone_y >= Y_W'(EDGE)};
    slot_x[0] <= tone_x;
    slot_y[0] <= tone_y;
    for (int s = 1; s < LATENCY; s++) begin
      slot_x[s] <= slot_x[s-1];
      slot_y[s] <= slot_y[s-1];
    end
  end

  // Count the outputs of the frame
  assign frame_pixels = 32'(width) * 32'(height);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      emitted <= '0;
    end else if (win_valid) begin
      emitted <= emitted + 32'd1;
    end
  end

  // Check the pipeline is empty when a frame starts
  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !tone_valid && slot_valid == '0);

  // Check every slot at column and row 2 or later emits after a fixed latency
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid == (slot_valid[LATENCY-1] && slot_emit[LATENCY-1]));

  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid |-> win_x == slot_x[LATENCY-1] - X_W'(EDGE) &&
      win_y == slot_y[LATENCY-1] - Y_W'(EDGE));

  a_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid |-> 32'(win_x) < 32'(width) && 32'(win_y) < 32'(height));

  // Check a frame emits exactly W*H pixels
  a_frame_bound :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> emitted < frame_pixels);

  a_frame_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid && 32'(win_x) + 32'd1 == 32'(width) && 32'(win_y) + 32'd1 == 32'(height)
      |-> emitted + 32'd1 == frame_pixels);

  // Check a line buffer never reads and writes in one cycle
  for (genvar b = 0; b < LINE_BUFFERS; b++) begin : g_buffer
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_request[b] && write_request[b]));
  end
endmodule
