// Destination write port

module sqb_dst_port
  import sqb_pkg::*;
#(
    parameter int unsigned BANKS = 2
) (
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
    output logic [BANKS-1:0][SUB_BANKS-1:0] busy,
    output logic ram_bank,
    output logic [SUB_BANKS-1:0] ram_enable,
    output logic [SUB_BANKS-1:0] ram_write,
    output logic [SUB_BANKS-1:0][LINE_W-1:0] ram_line,
    output logic [SUB_BANKS-1:0][WORD_BITS-1:0] ram_wdata,
    input logic [BANKS-1:0][SUB_BANKS-1:0][WORD_BITS-1:0] ram_rdata
);
  // Request stage
  localparam int unsigned REQUEST_W = 1 + SUB_BANKS * (2 + LINE_W + 2 * WORD_BITS);
  logic [SUB_BANKS-1:0] in_full;
  logic held_valid;
  logic held_bank;
  logic [SUB_BANKS-1:0] held_enable;
  logic [SUB_BANKS-1:0][LINE_W-1:0] held_line;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] held_data;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] held_mask;
  logic [SUB_BANKS-1:0] held_full;
  logic take;

  // Merge cycle
  logic [SUB_BANKS-1:0] merge_pending;
  logic merge_bank;
  logic [SUB_BANKS-1:0][LINE_W-1:0] merge_line;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] merge_data;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] merge_mask;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] merge_rdata;

  // Hold each request in a skid buffer before it reaches the sub-banks
  // Ready comes from the skid's spare flag, so no path runs from the request ports to ready
  // or to the RAM pins.
  always_comb begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      in_full[i] = (in_mask[i] == '1);
    end
  end

  sqb_skid #(
      .WIDTH(REQUEST_W)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  ({in_bank, in_enable, in_full, in_line, in_data, in_mask}),
      .out_valid(held_valid),
      .out_ready(take),
      .out_data ({held_bank, held_enable, held_full, held_line, held_data, held_mask})
  );

  assign take = held_valid && ((held_enable & merge_pending) == '0)
      && (merge_pending == '0 || held_bank == merge_bank);
  assign idle = !held_valid && (merge_pending == '0);

  // Mark the sub-banks this port may drive in the cycle, from registers alone
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      busy[b] = (merge_bank == 1'(b)) ? merge_pending : '0;
      if (held_valid && held_bank == 1'(b)) begin
        busy[b] = busy[b] | held_enable;
      end
    end
  end

  // Drive the sub-banks: merges first, then the held request
  assign ram_bank = (merge_pending != '0) ? merge_bank : held_bank;
  assign merge_rdata = ram_rdata[merge_bank];

  always_comb begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      if (merge_pending[i]) begin
        ram_enable[i] = 1'b1;
        ram_write[i]  = 1'b1;
        ram_line[i]   = merge_line[i];
        ram_wdata[i]  = (merge_rdata[i] & ~merge_mask[i]) | (merge_data[i] & merge_mask[i]);
      end else begin
        ram_enable[i] = take && held_enable[i];
        ram_write[i]  = held_full[i];
        ram_line[i]   = held_line[i];
        ram_wdata[i]  = held_data[i];
      end
    end
  end

  // Keep partial words for the merge cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_pending <= '0;
    end else begin
      merge_pending <= take ? (held_enable & ~held_full) : '0;
    end
  end

  // Copy the held request every cycle, which is used only after a take
  always_ff @(posedge clk) begin
    merge_bank <= held_bank;
    merge_line <= held_line;
    merge_data <= held_data;
    merge_mask <= held_mask;
  end
endmodule
