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

    // Sum of the block bounds so far, six cycles behind the rows
    output logic [15:0] total
);
  localparam int unsigned LEVELS = 16;
  localparam int unsigned MAGNITUDE_W = 12;
  localparam int unsigned LENGTH_W = 5;
  localparam int unsigned MAX_SUFFIX = 6;
  localparam int unsigned BLOCK_W = 10;
  localparam int unsigned REACH_SLOTS = 8;

  logic [LEVELS-1:0][MAGNITUDE_W-1:0] magnitude;
  logic [LEVELS-1:0] big;
  logic [1:0][LENGTH_W-1:0] coeffs;
  logic split_q;
  logic valid_q;
  logic [LEVELS-1:0][MAGNITUDE_W-1:0] magnitude_q;
  logic [LEVELS-1:0][2:0] suffix_max;
  logic [1:0][LENGTH_W-1:0] coeffs_q;
  logic split_q2;
  logic valid_q2;
  logic [LEVELS-1:0][MAX_SUFFIX:0][LENGTH_W-1:0] lengths;
  logic [LEVELS-1:0][2:0] suffix_max_q;
  logic [1:0][LENGTH_W-1:0] coeffs_q1;
  logic split_q2b;
  logic valid_q2b;
  logic [LEVELS-1:0][LENGTH_W-1:0] length;
  logic [1:0][LENGTH_W-1:0] coeffs_q2;
  logic split_q3;
  logic valid_q3;
  logic [1:0][BLOCK_W-1:0] block_bits;
  logic valid_q4;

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

  // Larger of two lengths
  function automatic logic [LENGTH_W-1:0] longer(logic [LENGTH_W-1:0] first,
                                                 logic [LENGTH_W-1:0] second);
    return (second > first) ? second : first;
  endfunction

  // Magnitudes, levels above 3 and nonzero counts
  always_ff @(posedge clk) begin
    logic [1:0][LENGTH_W-1:0] count;
    count = '0;
    for (int index = 0; index < LEVELS; index++) begin
      logic signed [LEVEL_W-1:0] level;
      logic part;
      level = $signed(in_levels[LEVEL_W*index+:LEVEL_W]);
      magnitude[index] <= MAGNITUDE_W'((level < 0) ? -level : level);
      big[index] <= (level > 3) || (level < -3);
      part = in_chroma_dc && (index >= 4);
      if (level != 0) begin
        count[part] = count[part] + LENGTH_W'(1);
      end
    end
    coeffs  <= count;
    split_q <= in_chroma_dc;
  end

  // Levels are coded from the last scan position down, and the suffix length grows by at most
  // one after each level above 3, so a level's suffix length is at most one more than the
  // number of such levels after it in its block
  always_ff @(posedge clk) begin
    for (int index = 0; index < LEVELS; index++) begin
      logic [LENGTH_W-1:0] later;
      int last;
      last  = (split_q && index < 4) ? 3 : ((split_q && index < 8) ? 7 : LEVELS - 1);
      later = '0;
      for (int other = index + 1; other < LEVELS; other++) begin
        if (other <= last && big[other]) begin
          later = later + LENGTH_W'(1);
        end
      end
      suffix_max[index] <= (later >= LENGTH_W'(MAX_SUFFIX - 1)) ? 3'(MAX_SUFFIX) :
          3'(later + LENGTH_W'(1));
    end
    magnitude_q <= magnitude;
    coeffs_q <= coeffs;
    split_q2 <= split_q;
  end

  // Code length of each level at every suffix length
  always_ff @(posedge clk) begin
    for (int index = 0; index < LEVELS; index++) begin
      for (int suffix = 0; suffix <= MAX_SUFFIX; suffix++) begin
        lengths[index][suffix] <= (magnitude_q[index] == '0) ? '0 :
            level_length(magnitude_q[index], suffix);
      end
    end
    suffix_max_q <= suffix_max;
    coeffs_q1 <= coeffs_q;
    split_q2b <= split_q2;
  end

  // Longest code of each level over the suffix lengths it can reach
  always_ff @(posedge clk) begin
    for (int index = 0; index < LEVELS; index++) begin
      logic [REACH_SLOTS-1:0][LENGTH_W-1:0] reach;
      logic [REACH_SLOTS/2-1:0][LENGTH_W-1:0] pairs;
      logic [REACH_SLOTS/4-1:0][LENGTH_W-1:0] quads;

      // Mask the lengths out of reach, then take maxima over a tree of pairs
      reach = '0;
      for (int suffix = 0; suffix <= MAX_SUFFIX; suffix++) begin
        if (3'(suffix) <= suffix_max_q[index]) begin
          reach[suffix] = lengths[index][suffix];
        end
      end
      for (int pair = 0; pair < REACH_SLOTS / 2; pair++) begin
        pairs[pair] = longer(reach[2*pair], reach[2*pair+1]);
      end
      for (int quad = 0; quad < REACH_SLOTS / 4; quad++) begin
        quads[quad] = longer(pairs[2*quad], pairs[2*quad+1]);
      end
      length[index] <= longer(quads[0], quads[1]);
    end
    coeffs_q2 <= coeffs_q1;
    split_q3  <= split_q2b;
  end

  // Block bits: 6 for an empty block, else 38 + 2 per level + the level codes, which covers the
  // coeff_token, total_zeros and every run_before
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      logic [BLOCK_W-1:0] sum;
      sum = '0;
      for (int index = 0; index < LEVELS; index++) begin
        if (((split_q3 && index >= 4) ? 1 : 0) == part && (!split_q3 || index < 8)) begin
          sum = sum + BLOCK_W'(length[index]);
        end
      end
      if (part == 1 && !split_q3) begin
        block_bits[part] <= '0;
      end else if (coeffs_q2[part] == '0) begin
        block_bits[part] <= BLOCK_W'(6);
      end else begin
        block_bits[part] <= sum + BLOCK_W'(38) + BLOCK_W'({coeffs_q2[part], 1'b0});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      valid_q2 <= 1'b0;
      valid_q2b <= 1'b0;
      valid_q3 <= 1'b0;
      valid_q4 <= 1'b0;
      total <= '0;
    end else begin
      valid_q   <= in_valid;
      valid_q2  <= valid_q;
      valid_q2b <= valid_q2;
      valid_q3  <= valid_q2b;
      valid_q4  <= valid_q3;
      if (clear) begin
        total <= '0;
      end else if (valid_q4) begin
        total <= total + 16'(block_bits[0]) + 16'(block_bits[1]);
      end
    end
  end
endmodule
