// Two-port RAM with free read data

module sqb_ram_2p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic write,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,
    input logic read,
    input logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);
  // Leave the read data undriven, so that the proof script makes it free in every cycle
  logic [WIDTH-1:0] free_data;
  logic unused_inputs;

  assign read_data = free_data;
  assign unused_inputs = ^{clk, write, write_addr, write_data, read, read_addr};
endmodule
