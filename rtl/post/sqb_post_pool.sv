// 2x2 OR pooling

module sqb_post_pool
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic pool_enable,
    input logic [DIM_W-1:0] out_w,
    input logic [DIM_W-1:0] out_h,
    input logic in_valid,
    input logic [DIM_W-1:0] in_x,
    input logic [DIM_W-1:0] in_y,
    input logic [GRP_W-1:0] in_group,
    input logic [LANES-1:0] in_bits,
    output logic out_valid,
    output logic [DIM_W-1:0] out_x,
    output logic [DIM_W-1:0] out_y,
    output logic [GRP_W-1:0] out_group,
    output logic [LANES-1:0] out_bits,
    output logic absorbed
);
  localparam int unsigned LINE_AW = $clog2(POOL_LINE);
  // Give every address a row, so a read never passes the end of the buffer
  localparam int unsigned LINE_ROWS = 1 << LINE_AW;

  logic [DIM_W-1:0] pool_x;
  logic [DIM_W-1:0] pool_y;
  logic in_range;
  logic odd_row;
  logic odd_col;
  logic [LANES-1:0] left_bits;
  logic [LANES-1:0] above_bits;
  logic [LANES-1:0] above_q;
  logic read_pending;
  logic line_enable;
  logic line_write;
  logic [LANES-1:0] line_rdata;
  logic emit;

  assign pool_x = in_x >> 1;
  assign pool_y = in_y >> 1;
  assign in_range = (pool_x < out_w) && (pool_y < out_h);
  assign odd_row = in_y[0];
  assign odd_col = in_x[0];

  // Write pooled pairs of even rows, read them back on odd rows
  assign line_enable = in_valid && pool_enable && in_range && (odd_row != odd_col);
  assign line_write = !odd_row;

  sqb_ram_1p #(
      .DEPTH(LINE_ROWS),
      .WIDTH(LANES)
  ) u_line (
      .clk(clk),
      .enable(line_enable),
      .write(line_write),
      .addr(LINE_AW'(pool_x)),
      .wdata(left_bits | in_bits),
      .rdata(line_rdata)
  );

  // Keep the row above once read; the pixel that needs it may come later
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      read_pending <= 1'b0;
    end else begin
      read_pending <= line_enable && !line_write;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      above_q <= line_rdata;
    end
  end

  assign above_bits = read_pending ? line_rdata : above_q;

  // Hold the left pixel of each pair
  always_ff @(posedge clk) begin
    if (in_valid && !odd_col) begin
      left_bits <= in_bits;
    end
  end

  assign emit = in_valid && (!pool_enable || (in_range && odd_row && odd_col));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
      absorbed  <= 1'b0;
    end else begin
      out_valid <= emit;
      absorbed  <= in_valid && !emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_x <= pool_enable ? pool_x : in_x;
      out_y <= pool_enable ? pool_y : in_y;
      out_group <= in_group;
      out_bits <= pool_enable ? (left_bits | in_bits | above_bits) : in_bits;
    end
  end
endmodule
