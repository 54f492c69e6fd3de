// Bound on the residual bits of a macroblock

module sqb_enc_bitbound
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start a new sum
    input logic clear,

    // One coefficient buffer row of levels; the chroma DC row holds two blocks of four
    input logic in_valid,
    input logic [COEF_W-1:0] in_levels,
    input logic in_chroma_dc,

    // Sum of the block bounds so far, three cycles behind the rows
    output logic [15:0] total
);
  localparam int unsigned LEVELS = 16;
  localparam int unsigned MAGNITUDE_W = 12;
  localparam int unsigned LENGTH_W = 5;
  localparam int unsigned MAX_SUFFIX = 6;
  localparam int unsigned BLOCK_W = 10;

  logic [LEVELS-1:0][MAGNITUDE_W-1:0] magnitude;
  logic [1:0][2:0] suffix_max;
  logic [1:0][LENGTH_W-1:0] coeffs;
  logic split_q;
  logic valid_q;
  logic [LEVELS-1:0][LENGTH_W-1:0] length;
  logic [1:0][LENGTH_W-1:0] coeffs_q;
  logic split_q2;
  logic valid_q2;
  logic [1:0][BLOCK_W-1:0] block_bits;
  logic valid_q3;

  // Code length of magnitude a at suffix length s, for the negative level
  function automatic logic [LENGTH_W-1:0] level_length(logic [MAGNITUDE_W-1:0] value, int suffix);
    logic [MAGNITUDE_W:0] code;
    logic [MAGNITUDE_W:0] prefix;
    code = {value, 1'b0} - (MAGNITUDE_W + 1)'(1);
    if (suffix == 0) begin
      if (code < (MAGNITUDE_W + 1)'(14)) begin
        return LENGTH_W'(code + (MAGNITUDE_W + 1)'(1));
      end else if (code < (MAGNITUDE_W + 1)'(30)) begin
        return LENGTH_W'(19);
      end
      return LENGTH_W'(28);
    end
    prefix = code >> suffix;
    if (prefix < (MAGNITUDE_W + 1)'(15)) begin
      return LENGTH_W'(prefix + (MAGNITUDE_W + 1)'(1 + suffix));
    end
    return LENGTH_W'(28);
  endfunction

  // Magnitudes, nonzero counts and the largest suffix length each block can reach
  always_ff @(posedge clk) begin
    logic [1:0][LENGTH_W-1:0] count;
    logic [1:0][LENGTH_W-1:0] big;
    count = '0;
    big   = '0;
    for (int index = 0; index < LEVELS; index++) begin
      logic signed [LEVEL_W-1:0] level;
      logic part;
      level = $signed(in_levels[LEVEL_W*index+:LEVEL_W]);
      magnitude[index] <= MAGNITUDE_W'((level < 0) ? -level : level);
      part = in_chroma_dc && (index >= 4);
      if (level != 0) begin
        count[part] = count[part] + LENGTH_W'(1);
      end
      if (level > 3 || level < -3) begin
        big[part] = big[part] + LENGTH_W'(1);
      end
    end
    for (int part = 0; part < 2; part++) begin
      suffix_max[part] <= (big[part] >= LENGTH_W'(MAX_SUFFIX - 1)) ? 3'(MAX_SUFFIX) :
          3'(big[part] + LENGTH_W'(1));
    end
    coeffs  <= count;
    split_q <= in_chroma_dc;
  end

  // Longest code of each level over the suffix lengths its block can reach
  always_ff @(posedge clk) begin
    for (int index = 0; index < LEVELS; index++) begin
      logic [LENGTH_W-1:0] longest;
      logic [2:0] limit;
      limit   = suffix_max[(split_q&&index>=4)?1 : 0];
      longest = '0;
      if (magnitude[index] != '0) begin
        for (int suffix = 0; suffix <= MAX_SUFFIX; suffix++) begin
          if (3'(suffix) <= limit && level_length(magnitude[index], suffix) > longest) begin
            longest = level_length(magnitude[index], suffix);
          end
        end
      end
      length[index] <= longest;
    end
    coeffs_q <= coeffs;
    split_q2 <= split_q;
  end

  // Block bits: 6 for an empty block, else 25 + 11 per further level + the level codes
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      logic [BLOCK_W-1:0] sum;
      sum = '0;
      for (int index = 0; index < LEVELS; index++) begin
        if (((split_q2 && index >= 4) ? 1 : 0) == part && (!split_q2 || index < 8)) begin
          sum = sum + BLOCK_W'(length[index]);
        end
      end
      if (part == 1 && !split_q2) begin
        block_bits[part] <= '0;
      end else if (coeffs_q[part] == '0) begin
        block_bits[part] <= BLOCK_W'(6);
      end else begin
        block_bits[part] <= sum + BLOCK_W'(25) + BLOCK_W'(11) * BLOCK_W'(coeffs_q[part] - 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q3 <= 1'b0;
      total <= '0;
    end else begin
      valid_q  <= in_valid;
      valid_q2 <= valid_q;
      valid_q3 <= valid_q2;
      if (clear) begin
        total <= '0;
      end else if (valid_q3) begin
        total <= total + 16'(block_bits[0]) + 16'(block_bits[1]);
      end
    end
  end
endmodule
