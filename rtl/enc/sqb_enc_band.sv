// Rows of differences to 4x4 blocks

module sqb_enc_band
  import sqb_enc_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Rows of sixteen differences, four rows a band
    input logic in_valid,
    input logic signed [15:0][8:0] in_row,
    input logic [1:0] in_index,
    input logic [TAG_W-1:0] in_tag,

    // The band's four blocks, left to right, one a cycle
    output logic out_valid,
    output logic signed [15:0][8:0] out_block,
    output logic [1:0] out_column,
    output logic [TAG_W-1:0] out_tag
);
  logic signed [1:0][3:0][15:0][8:0] rows;
  logic [1:0][TAG_W-1:0] tags;
  logic fill;
  logic [1:0] ready;
  logic drain;
  logic [1:0] column;

  // Fill one band while the other drains
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill   <= 1'b0;
      drain  <= 1'b0;
      ready  <= '0;
      column <= '0;
    end else begin
      if (in_valid && in_index == 2'd3) begin
        fill <= !fill;
        ready[fill] <= 1'b1;
      end
      if (ready[drain]) begin
        column <= column + 2'd1;
        if (column == 2'd3) begin
          ready[drain] <= 1'b0;
          drain <= !drain;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      rows[fill][in_index] <= in_row;
      tags[fill] <= in_tag;
    end
  end

  // Block out of the draining band
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= ready[drain];
    end
    out_column <= column;
    out_tag <= tags[drain];
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 4; x++) begin
        out_block[4*y+x] <= rows[drain][y][4*column+x];
      end
    end
  end
endmodule
