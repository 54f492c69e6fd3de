// Scratchpad debug access

module sqb_spad_debug
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_req,
    input logic in_write,
    input logic [15:0] in_addr,
    input logic [WORD_BITS-1:0] in_wdata,
    output logic rvalid,
    output logic [WORD_BITS-1:0] rdata,
    output logic ram_valid,
    output logic ram_bank,
    output logic [2:0] ram_sub_bank,
    output logic ram_write,
    output logic [LINE_W-1:0] ram_line,
    output logic [WORD_BITS-1:0] ram_wdata,
    input logic ram_grant,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] ram_rdata
);
  localparam int unsigned BANK_BIT = 15;

  logic read_wait;
  logic [2:0] read_sub_bank;
  logic req;
  logic write;
  logic [15:0] addr;
  logic [WORD_BITS-1:0] wdata;

  // Register the request ports
  // Each port feeds one flop and nothing else, so the hold padding of these short paths at the
  // fast corner stays off the request enable and its slow-corner setup path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req <= 1'b0;
    end else begin
      req <= in_req;
    end
  end

  always_ff @(posedge clk) begin
    write <= in_write;
    addr  <= in_addr;
    wdata <= in_wdata;
  end

  // Hold the access until its sub-bank is free
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_valid <= 1'b0;
      read_wait <= 1'b0;
      rvalid <= 1'b0;
    end else begin
      if (req) begin
        ram_valid <= 1'b1;
      end else if (ram_grant) begin
        ram_valid <= 1'b0;
      end
      read_wait <= ram_valid && ram_grant && !ram_write;
      rvalid <= read_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (req) begin
      ram_bank <= addr[BANK_BIT];
      ram_sub_bank <= addr[2:0];
      ram_line <= addr[3+:LINE_W];
      ram_write <= write;
      ram_wdata <= wdata;
    end
    if (ram_valid && ram_grant) begin
      read_sub_bank <= ram_sub_bank;
    end
    if (read_wait) begin
      rdata <= ram_rdata[read_sub_bank];
    end
  end

endmodule
