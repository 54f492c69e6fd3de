// Scratchpad bank

module sqb_spad_bank
  import sqb_pkg::*;
(
    input logic clk,
    input logic [SUB_BANKS-1:0] enable,
    input logic [SUB_BANKS-1:0] write,
    input logic [SUB_BANKS-1:0][LINE_W-1:0] line,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] wdata,
    output logic [SUB_BANKS-1:0][WORD_BITS-1:0] rdata
);
  for (genvar i = 0; i < SUB_BANKS; i++) begin : g_sub
    sqb_ram_1p #(
        .DEPTH(SPAD_DEPTH),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .clk   (clk),
        .enable(enable[i]),
        .write (write[i]),
        .addr  (line[i]),
        .wdata (wdata[i]),
        .rdata (rdata[i])
    );
  end
endmodule
