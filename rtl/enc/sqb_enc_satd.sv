// Halved 4x4 Hadamard SATD

module sqb_enc_satd
  import sqb_enc_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input logic clk,
    input logic rst_n,

    // One 4x4 difference block a cycle, raster order
    input logic in_valid,
    input logic signed [15:0][8:0] in_diff,
    input logic [TAG_W-1:0] in_tag,

    // (sum of |H d H^T| + 1) >> 1, four cycles later
    output logic out_valid,
    output logic [15:0] out_satd,
    output logic [TAG_W-1:0] out_tag
);
  localparam int unsigned ROW_W = 11;
  localparam int unsigned HAD_W = 13;
  localparam int unsigned SUM_W = 17;

  logic signed [15:0][ROW_W-1:0] rows;
  logic signed [15:0][HAD_W-1:0] coefs;
  logic [3:0][SUM_W-1:0] partial;
  logic [2:0] valid_line;
  logic [2:0][TAG_W-1:0] tag_line;

  // Transform each row, then each column
  always_ff @(posedge clk) begin
    for (int y = 0; y < 4; y++) begin
      logic signed [ROW_W-1:0] sum01;
      logic signed [ROW_W-1:0] sum23;
      logic signed [ROW_W-1:0] diff01;
      logic signed [ROW_W-1:0] diff23;
      sum01  = ROW_W'($signed(in_diff[4*y])) + ROW_W'($signed(in_diff[4*y+1]));
      sum23  = ROW_W'($signed(in_diff[4*y+2])) + ROW_W'($signed(in_diff[4*y+3]));
      diff01 = ROW_W'($signed(in_diff[4*y])) - ROW_W'($signed(in_diff[4*y+1]));
      diff23 = ROW_W'($signed(in_diff[4*y+2])) - ROW_W'($signed(in_diff[4*y+3]));
      rows[4*y]   <= sum01 + sum23;
      rows[4*y+1] <= sum01 - sum23;
      rows[4*y+2] <= diff01 - diff23;
      rows[4*y+3] <= diff01 + diff23;
    end
  end

  always_ff @(posedge clk) begin
    for (int x = 0; x < 4; x++) begin
      logic signed [HAD_W-1:0] sum01;
      logic signed [HAD_W-1:0] sum23;
      logic signed [HAD_W-1:0] diff01;
      logic signed [HAD_W-1:0] diff23;
      sum01  = HAD_W'($signed(rows[x])) + HAD_W'($signed(rows[4+x]));
      sum23  = HAD_W'($signed(rows[8+x])) + HAD_W'($signed(rows[12+x]));
      diff01 = HAD_W'($signed(rows[x])) - HAD_W'($signed(rows[4+x]));
      diff23 = HAD_W'($signed(rows[8+x])) - HAD_W'($signed(rows[12+x]));
      coefs[x] <= sum01 + sum23;
      coefs[4+x] <= sum01 - sum23;
      coefs[8+x] <= diff01 - diff23;
      coefs[12+x] <= diff01 + diff23;
    end
  end

  // Sum the magnitudes in two stages and halve with rounding
  always_ff @(posedge clk) begin
    for (int group = 0; group < 4; group++) begin
      logic [SUM_W-1:0] total;
      total = '0;
      for (int index = 0; index < 4; index++) begin
        logic signed [HAD_W-1:0] value;
        value = $signed(coefs[4*group+index]);
        total = total + SUM_W'((value < 0) ? HAD_W'(-value) : value);
      end
      partial[group] <= total;
    end
  end

  always_ff @(posedge clk) begin
    out_satd <= 16'((partial[0] + partial[1] + partial[2] + partial[3] + SUM_W'(1)) >> 1);
    out_tag  <= tag_line[2];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line <= '0;
      out_valid  <= 1'b0;
    end else begin
      valid_line <= {valid_line[1:0], in_valid};
      out_valid  <= valid_line[2];
    end
    tag_line <= {tag_line[1:0], in_tag};
  end
endmodule
