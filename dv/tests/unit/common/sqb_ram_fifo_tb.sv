// RAM FIFO unit harness, with the shape and bypass given by defines

`ifndef SQB_FIFO_WIDTH
`define SQB_FIFO_WIDTH 128
`endif
`ifndef SQB_FIFO_DEPTH
`define SQB_FIFO_DEPTH 64
`endif
`ifndef SQB_FIFO_BYPASS
`define SQB_FIFO_BYPASS 1
`endif

module sqb_ram_fifo_tb #(
    parameter  int unsigned WIDTH   = `SQB_FIFO_WIDTH,
    parameter  int unsigned DEPTH   = `SQB_FIFO_DEPTH,
    parameter  bit          BYPASS  = 1'(`SQB_FIFO_BYPASS),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count,
    output logic               ram_read,
    output logic               ram_write
);
  sqb_ram_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .BYPASS(BYPASS)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // Show the RAM's enables, so that the test can tell a pass around the RAM from one through it
  assign ram_read  = u_fifo.ram_read;
  assign ram_write = u_fifo.ram_write;
endmodule
