// Destination write port

module sqb_dst_port
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic in_bank,
    input logic [SUB_BANKS-1:0] in_enable,
    input logic [SUB_BANKS-1:0][LINE_W-1:0] in_line,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] in_data,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] in_mask,
    output logic idle,
    output logic ram_bank,
    output logic [SUB_BANKS-1:0] ram_enable,
    output logic [SUB_BANKS-1:0] ram_write,
    output logic [SUB_BANKS-1:0][LINE_W-1:0] ram_line,
    output logic [SUB_BANKS-1:0][WORD_BITS-1:0] ram_wdata,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] ram_rdata
);
  logic [SUB_BANKS-1:0] merge_pending;
  logic merge_bank;
  logic [SUB_BANKS-1:0][LINE_W-1:0] merge_line;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] merge_data;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] merge_mask;
  logic [SUB_BANKS-1:0] full_mask;
  logic accept;

  // Hold requests that meet a merge in flight
  assign in_ready = ((in_enable & merge_pending) == '0) && (merge_pending == '0 || in_bank == merge_bank);
  assign accept = in_valid && in_ready;
  assign idle = (merge_pending == '0);

  always_comb begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      full_mask[i] = (in_mask[i] == '1);
    end
  end

  // Drive the sub-banks: merges first, then the new request
  assign ram_bank = (merge_pending != '0) ? merge_bank : in_bank;

  always_comb begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      if (merge_pending[i]) begin
        ram_enable[i] = 1'b1;
        ram_write[i]  = 1'b1;
        ram_line[i]   = merge_line[i];
        ram_wdata[i]  = (ram_rdata[i] & ~merge_mask[i]) | (merge_data[i] & merge_mask[i]);
      end else begin
        ram_enable[i] = accept && in_enable[i];
        ram_write[i]  = full_mask[i];
        ram_line[i]   = in_line[i];
        ram_wdata[i]  = in_data[i];
      end
    end
  end

  // Keep partial words for the merge cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_pending <= '0;
    end else begin
      merge_pending <= accept ? (in_enable & ~full_mask) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      merge_bank <= in_bank;
      merge_line <= in_line;
      merge_data <= in_data;
      merge_mask <= in_mask;
    end
  end
endmodule
