// CAVLC residual block coder

module sqb_enc_cavlc_block
  import sqb_enc_pkg::*;
  import sqb_enc_vlc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [15:0][LEVEL_W-1:0] in_levels,
    input block_kind_e in_kind,
    input logic [1:0] in_table,
    input logic in_last,
    output logic out_valid,
    input logic out_ready,
    output vlc_t out_code,
    output logic out_last
);
  localparam int unsigned POS_W = 4;
  localparam int unsigned CODE_NUM_W = 13;
  localparam int unsigned MAG_W = 12;
  localparam int unsigned ESCAPE_LEN = 28;
  localparam int unsigned ESCAPE_SUFFIX = 12;
  localparam int unsigned SUFFIX_MAX = 6;

  // One nonzero level, highest scan position first
  typedef struct packed {
    logic [CODE_NUM_W-1:0] level_code;
    logic [MAG_W-1:0] magnitude;
    logic negative;
    logic [POS_W-1:0] pos;
  } entry_t;

  // What the emitter needs of one scanned block
  typedef struct packed {
    block_kind_e kind;
    logic [1:0] table_index;
    logic last;
    logic [COUNT_W-1:0] total;
    logic [1:0] ones;
    logic [POS_W:0] zeros;
  } summary_t;

  typedef enum logic [2:0] {
    EMIT_TOKEN,
    EMIT_SIGNS,
    EMIT_LEVELS,
    EMIT_ZEROS,
    EMIT_RUNS
  } emit_state_e;

  // Scan state
  logic scan_busy;
  logic scan_set;
  logic [15:0][LEVEL_W-1:0] scan_levels;
  logic [15:0] scan_mask;
  block_kind_e scan_kind;
  logic [1:0] scan_table;
  logic scan_last;
  logic [POS_W-1:0] scan_first;
  logic [COUNT_W-1:0] scan_count;
  logic [1:0] scan_ones;
  logic scan_ones_open;
  logic scan_last_one;
  logic [COUNT_W-1:0] scan_total;
  logic [POS_W:0] scan_zeros;
  logic [POS_W-1:0] scan_top;
  logic [POS_W-1:0] scan_high;
  logic scan_high_seen;
  logic scan_done;
  logic [POS_W-1:0] next_pos;
  logic signed [LEVEL_W-1:0] next_level;
  logic [MAG_W-1:0] next_magnitude;
  logic next_is_one;
  logic [CODE_NUM_W-1:0] next_code;
  logic [15:0][MAG_W-1:0] position_magnitude;
  logic [15:0] position_one;
  logic [15:0][CODE_NUM_W-1:0] position_code;
  logic [15:0][CODE_NUM_W-1:0] position_code_less;

  // Two entry sets, so one block scans while the one before it is sent
  entry_t entries[2][16];
  summary_t info[2];
  logic [1:0] set_full;
  logic emit_set;

  // Emit state
  emit_state_e emit_state;
  logic [POS_W-1:0] emit_index;
  logic [POS_W-1:0] index_step;
  logic emit_primed;
  logic [2:0] emit_signs;
  logic [2:0] suffix_length;
  logic [POS_W:0] zeros_left;
  summary_t emit_info;
  logic [CODE_NUM_W-1:0] emit_level_code;
  logic [MAG_W-1:0] emit_magnitude;
  logic [POS_W-1:0] emit_pos;
  logic [POS_W-1:0] emit_next_pos;
  logic emit_step;
  logic emit_block_done;
  vlc_t token_code;
  vlc_t sign_code;
  vlc_t level_code;
  vlc_t zeros_code;
  vlc_t run_code;
  logic [POS_W-1:0] run_value;
  logic [2:0] run_table;
  logic [2:0] suffix_next;
  logic no_zeros;

  // Limit the nonzero mask to the positions that the block kind codes
  function automatic logic [15:0] kind_mask(block_kind_e kind);
    unique case (kind)
      BLOCK_AC: return 16'hFFFE;
      BLOCK_CHROMA_DC: return 16'h000F;
      default: return 16'hFFFF;
    endcase
  endfunction

  function automatic logic [4:0] kind_coeffs(block_kind_e kind);
    unique case (kind)
      BLOCK_AC: return 5'd15;
      BLOCK_CHROMA_DC: return 5'd4;
      default: return 5'd16;
    endcase
  endfunction

  // Take a block while the scan is free
  assign in_ready = !scan_busy;

  // Pick the highest remaining nonzero level
  always_comb begin
    next_pos = '0;
    for (int p = 0; p < 16; p++) begin
      if (scan_mask[p]) begin
        next_pos = POS_W'(p);
      end
    end
  end

  // Form the magnitude and both level codes at every position, so that the pick only selects.
  // The code is less 2 for the first level after fewer than three trailing ones.
  always_comb begin
    for (int p = 0; p < 16; p++) begin
      logic signed [LEVEL_W-1:0] level;
      level = $signed(scan_levels[p]);
      position_magnitude[p] = level[LEVEL_W-1] ? MAG_W'(-level) : MAG_W'(level);
      position_one[p] = (position_magnitude[p] == MAG_W'(1));
      position_code[p] = {position_magnitude[p], 1'b0}
          - (level[LEVEL_W-1] ? CODE_NUM_W'(1) : CODE_NUM_W'(2));
      position_code_less[p] = {position_magnitude[p], 1'b0}
          - (level[LEVEL_W-1] ? CODE_NUM_W'(3) : CODE_NUM_W'(4));
    end
  end

  assign next_level = $signed(scan_levels[next_pos]);
  assign next_magnitude = position_magnitude[next_pos];
  assign next_is_one = position_one[next_pos];
  assign next_code = (scan_ones_open && !next_is_one && (scan_count < COUNT_W'(3)))
      ? position_code_less[next_pos] : position_code[next_pos];

  assign scan_done = scan_busy && ((scan_mask == '0) || (scan_mask == (16'(1) << next_pos)))
      && !set_full[scan_set];

  // Scan one nonzero level a cycle into the free set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_busy <= 1'b0;
      scan_set  <= 1'b0;
      set_full  <= '0;
    end else begin
      if (in_valid && in_ready) begin
        scan_busy <= 1'b1;
      end else if (scan_done) begin
        scan_busy <= 1'b0;
        scan_set  <= !scan_set;
      end
      set_full <= (set_full | (scan_done ? (2'b01 << scan_set) : 2'b00))
          & ~(emit_block_done ? (2'b01 << emit_set) : 2'b00);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      scan_levels <= in_levels;
      for (int p = 0; p < 16; p++) begin
        scan_mask[p] <= (in_levels[p] != '0) && kind_mask(in_kind) [p];
      end
      scan_kind <= in_kind;
      scan_table <= in_table;
      scan_last <= in_last;
      scan_first <= (in_kind == BLOCK_AC) ? POS_W'(1) : POS_W'(0);
      scan_count <= '0;
      scan_ones <= '0;
      scan_ones_open <= 1'b1;
      scan_high_seen <= 1'b0;
    end else if (scan_busy && !set_full[scan_set] && (scan_mask != '0)) begin
      entries[scan_set][scan_count[POS_W-1:0]] <= '{
          level_code: next_code,
          magnitude: next_magnitude,
          negative: next_level[LEVEL_W-1],
          pos: next_pos
      };
      scan_mask[next_pos] <= 1'b0;
      scan_count <= scan_count + COUNT_W'(1);
      if (scan_ones_open && next_is_one && (scan_count < COUNT_W'(3))) begin
        scan_ones <= scan_ones + 2'd1;
      end else begin
        scan_ones_open <= 1'b0;
      end
      if (!scan_high_seen) begin
        scan_high <= next_pos;
        scan_high_seen <= 1'b1;
      end
    end
  end

  // Close the block with its counts, the last level included
  assign scan_last_one = scan_ones_open && (scan_count < COUNT_W'(3)) && (scan_mask != '0)
      && next_is_one;
  assign scan_total = scan_count + COUNT_W'(scan_mask != '0);
  assign scan_top = scan_high_seen ? scan_high : next_pos;
  assign scan_zeros = (POS_W + 1)'(scan_top) + (POS_W + 1)'(1) - (POS_W + 1)'(scan_first)
      - (POS_W + 1)'(scan_total);

  always_ff @(posedge clk) begin
    if (scan_done) begin
      info[scan_set] <= '{
          kind: scan_kind,
          table_index: scan_table,
          last: scan_last,
          total: scan_total,
          ones: scan_ones + 2'(scan_last_one),
          zeros: (scan_total == '0) ? '0 : scan_zeros
      };
    end
  end

  // Send the oldest full set
  always_comb begin
    index_step = emit_index;
    if (emit_step) begin
      unique case (emit_state)
        EMIT_TOKEN: index_step = POS_W'(emit_info.ones);
        EMIT_SIGNS: begin
          if (COUNT_W'(emit_info.ones) == emit_info.total) begin
            index_step = '0;
          end
        end
        EMIT_LEVELS: begin
          if (COUNT_W'(emit_index) + COUNT_W'(1) == emit_info.total) begin
            index_step = '0;
          end else begin
            index_step = emit_index + POS_W'(1);
          end
        end
        EMIT_ZEROS: index_step = '0;
        EMIT_RUNS: index_step = emit_index + POS_W'(1);
        default: index_step = emit_index;
      endcase
    end
  end

  // Read the entry of the next step into registers, with the set taken from its register only.
  // The end of a block therefore costs one idle cycle while the other set is read, and a set
  // that is still scanning sends its first code one cycle after it fills.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_primed <= 1'b0;
    end else begin
      emit_primed <= set_full[emit_set] && !emit_block_done;
    end
  end

  always_ff @(posedge clk) begin
    emit_info <= info[emit_set];
    emit_level_code <= entries[emit_set][index_step].level_code;
    emit_magnitude <= entries[emit_set][index_step].magnitude;
    emit_pos <= entries[emit_set][index_step].pos;
    emit_next_pos <= entries[emit_set][index_step+POS_W'(1)].pos;
    emit_signs <= {
      entries[emit_set][0].negative, entries[emit_set][1].negative, entries[emit_set][2].negative
    };
  end

  assign no_zeros = (emit_info.total == '0) || (emit_info.total == kind_coeffs(emit_info.kind));

  // coeff_token
  always_comb begin
    logic [6:0] index;
    index = {emit_info.total, emit_info.ones};
    token_code = '0;
    if (emit_info.kind == BLOCK_CHROMA_DC) begin
      token_code.code   = CODE_W'(CHROMA_DC_TOKEN_CODE[index[4:0]]);
      token_code.length = CODE_LEN_W'(CHROMA_DC_TOKEN_LEN[index[4:0]]);
    end else begin
      token_code.code   = CODE_W'(TOKEN_CODE[emit_info.table_index][index]);
      token_code.length = CODE_LEN_W'(TOKEN_LEN[emit_info.table_index][index]);
    end
  end

  // Trailing one signs, first scanned first
  always_comb begin
    sign_code.code   = CODE_W'(emit_signs >> (2'd3 - emit_info.ones));
    sign_code.length = CODE_LEN_W'(emit_info.ones);
  end

  // Level prefix and suffix at the current suffix length
  always_comb begin
    logic [CODE_NUM_W-1:0] code_number;
    logic [CODE_NUM_W-1:0] prefix;
    logic [CODE_NUM_W-1:0] suffix_marker;
    logic [CODE_NUM_W-1:0] suffix_mask;
    logic [CODE_NUM_W-1:0] escape_base;
    logic [CODE_NUM_W-1:0] suffix_bits;
    code_number = emit_level_code;
    prefix = code_number >> suffix_length;
    suffix_marker = CODE_NUM_W'(1) << suffix_length;
    suffix_mask = suffix_marker - CODE_NUM_W'(1);
    escape_base = CODE_NUM_W'(15) << suffix_length;
    suffix_bits = suffix_marker | (code_number & suffix_mask);
    level_code = '0;
    if (suffix_length == '0) begin
      if (code_number < CODE_NUM_W'(14)) begin
        level_code.code   = CODE_W'(1);
        level_code.length = CODE_LEN_W'(code_number + CODE_NUM_W'(1));
      end else if (code_number < CODE_NUM_W'(30)) begin
        level_code.code   = CODE_W'(16) | CODE_W'(code_number - CODE_NUM_W'(14));
        level_code.length = CODE_LEN_W'(19);
      end else begin
        level_code.code   = CODE_W'(4096) | CODE_W'(code_number - CODE_NUM_W'(30));
        level_code.length = CODE_LEN_W'(ESCAPE_LEN);
      end
    end else if (prefix < CODE_NUM_W'(15)) begin
      level_code.code   = CODE_W'(suffix_bits);
      level_code.length = CODE_LEN_W'(prefix) + CODE_LEN_W'(suffix_length) + CODE_LEN_W'(1);
    end else begin
      level_code.code   = CODE_W'(1 << ESCAPE_SUFFIX) | CODE_W'(code_number - escape_base);
      level_code.length = CODE_LEN_W'(ESCAPE_LEN);
    end
  end

  // Adapt the suffix length after each level
  always_comb begin
    logic [2:0] grown;
    grown = (suffix_length == '0) ? 3'd1 : suffix_length;
    suffix_next = grown;
    if ((grown < 3'(SUFFIX_MAX)) && (emit_magnitude > (MAG_W'(3) << (grown - 3'd1)))) begin
      suffix_next = grown + 3'd1;
    end
  end

  // total_zeros, with the row index held in range for blocks that send none
  always_comb begin
    logic [3:0] row;
    logic [1:0] chroma_row;
    row = ((emit_info.total == '0) || (emit_info.total[4])) ? 4'd0 : 4'(emit_info.total - 5'd1);
    chroma_row = (emit_info.total == '0) || (emit_info.total > COUNT_W'(3)) ? 2'd0
        : 2'(emit_info.total - 5'd1);
    zeros_code = '0;
    if (emit_info.kind == BLOCK_CHROMA_DC) begin
      zeros_code.code   = CODE_W'(CHROMA_DC_ZEROS_CODE[chroma_row][emit_info.zeros[1:0]]);
      zeros_code.length = CODE_LEN_W'(CHROMA_DC_ZEROS_LEN[chroma_row][emit_info.zeros[1:0]]);
    end else begin
      zeros_code.code   = CODE_W'(ZEROS_CODE[row][emit_info.zeros[3:0]]);
      zeros_code.length = CODE_LEN_W'(ZEROS_LEN[row][emit_info.zeros[3:0]]);
    end
  end

  // run_before

  assign run_value = emit_pos - emit_next_pos - POS_W'(1);
  assign run_table = (zeros_left > (POS_W + 1)'(7)) ? 3'd6 : 3'(zeros_left - (POS_W + 1)'(1));

  always_comb begin
    run_code.code   = CODE_W'(RUN_CODE[run_table][run_value]);
    run_code.length = CODE_LEN_W'(RUN_LEN[run_table][run_value]);
  end

  // Step through the codes of the set. A primed set is still full, because only its own last
  // code clears it, so out_valid takes the primed flop alone and keeps the set select off the
  // output FIFO's write enable.
  always_comb begin
    out_valid = emit_primed;
    out_code = token_code;
    emit_block_done = 1'b0;
    unique case (emit_state)
      EMIT_TOKEN: begin
        out_code = token_code;
        emit_block_done = (emit_info.total == '0);
      end
      EMIT_SIGNS: begin
        out_code = sign_code;
        emit_block_done = (COUNT_W'(emit_info.ones) == emit_info.total) && no_zeros;
      end
      EMIT_LEVELS: begin
        out_code = level_code;
        emit_block_done = (COUNT_W'(emit_index) + COUNT_W'(1) == emit_info.total) && no_zeros;
      end
      EMIT_ZEROS: begin
        out_code = zeros_code;
        emit_block_done = (emit_info.zeros == '0) || (emit_info.total == COUNT_W'(1));
      end
      EMIT_RUNS: begin
        out_code = run_code;
        emit_block_done = (zeros_left == (POS_W + 1)'(run_value))
            || (COUNT_W'(emit_index) + COUNT_W'(2) >= emit_info.total);
      end
      default: out_code = token_code;
    endcase
    emit_step = out_valid && out_ready;
    emit_block_done = emit_block_done && emit_step;
  end

  assign out_last = emit_info.last && emit_block_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_state <= EMIT_TOKEN;
      emit_set <= 1'b0;
      emit_index <= '0;
      suffix_length <= '0;
      zeros_left <= '0;
    end else if (emit_step) begin
      if (emit_block_done) begin
        emit_state <= EMIT_TOKEN;
        emit_set   <= !emit_set;
        emit_index <= '0;
      end else begin
        emit_index <= index_step;
        unique case (emit_state)
          EMIT_TOKEN: begin
            suffix_length <= ((emit_info.total > COUNT_W'(10)) && (emit_info.ones != 2'd3))
                ? 3'd1 : 3'd0;
            zeros_left <= emit_info.zeros;
            if (emit_info.ones != '0) begin
              emit_state <= EMIT_SIGNS;
            end else begin
              emit_state <= EMIT_LEVELS;
            end
          end
          EMIT_SIGNS: begin
            emit_state <= (COUNT_W'(emit_info.ones) == emit_info.total) ? EMIT_ZEROS : EMIT_LEVELS;
          end
          EMIT_LEVELS: begin
            suffix_length <= suffix_next;
            if (COUNT_W'(emit_index) + COUNT_W'(1) == emit_info.total) begin
              emit_state <= EMIT_ZEROS;
            end
          end
          EMIT_ZEROS: begin
            emit_state <= EMIT_RUNS;
          end
          EMIT_RUNS: begin
            zeros_left <= zeros_left - (POS_W + 1)'(run_value);
          end
          default: emit_state <= EMIT_TOKEN;
        endcase
      end
    end
  end

endmodule
