// Entropy coder invariants

module sqb_enc_cavlc_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic commit,
    input logic space,
    input logic taken,
    input logic taken_last,
    input logic [1:0] filled,
    input logic header_taken,
    input logic [MB_ADDR_W-1:0] header_addr,
    input logic header_last,
    input logic bits_valid,
    input logic bits_ready,
    input bits_op_e bits_op,
    input logic [CODE_W-1:0] bits_code,
    input logic [CODE_LEN_W-1:0] bits_length,
    input logic [MB_ADDR_W-1:0] bits_first_mb,
    input logic bits_mb_end,
    input logic block_load,
    input logic [1:0] block_kind,
    input logic [15:0][LEVEL_W-1:0] block_levels,
    input logic [4:0] block_step,
    input coef_header_t header,
    input logic emit_primed,
    input logic emit_full
);
  localparam int unsigned TALLY_W = 32;

  logic [TALLY_W-1:0] commits;
  logic [TALLY_W-1:0] takens;
  logic [MB_ADDR_W-1:0] next_addr;
  logic frame_open;
  logic [4:0] nonzero;
  logic levels_in_range;
  logic block_counted;
  logic [COUNT_W-1:0] block_count;

  // Tally commits and releases, and the address that must be coded next
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits <= '0;
      takens <= '0;
      next_addr <= '0;
      frame_open <= 1'b0;
    end else begin
      commits <= commits + TALLY_W'(commit);
      takens  <= takens + TALLY_W'(taken);
      if (start) begin
        next_addr  <= '0;
        frame_open <= 1'b1;
      end else if (header_taken) begin
        next_addr <= header_addr + MB_ADDR_W'(1);
        if (header_last) begin
          frame_open <= 1'b0;
        end
      end
    end
  end

  // Count the nonzero levels of a block as it enters the block coder
  always_comb begin
    nonzero = '0;
    levels_in_range = 1'b1;
    for (int p = 0; p < 16; p++) begin
      if (((block_kind == 2'd0) || (block_kind == 2'd1 && p != 0) || (p < 4))) begin
        nonzero += 5'(block_levels[p] != '0);
        if (($signed(
                block_levels[p]
            ) > $signed(
                16'(LEVEL_MAX)
            )) || ($signed(
                block_levels[p]
            ) < -$signed(
                16'(LEVEL_MAX)
            ))) begin
          levels_in_range = 1'b0;
        end
      end
    end
  end

  // Look up the header's count of a luma or chroma AC block
  always_comb begin
    block_counted = 1'b0;
    block_count   = '0;
    if ((block_step >= 5'd1) && (block_step <= 5'd16)) begin
      block_counted = 1'b1;
      block_count   = header.luma_counts[block_step-5'd1];
    end else if (block_step >= 5'd19) begin
      block_counted = 1'b1;
      block_count   = header.chroma_counts[3'(block_step-5'd19)];
    end
  end

  // Check a half is committed only while one is free, and released only when full
  a_commit_with_space :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> filled != 2'd2);

  a_space_matches :
  assert property (@(posedge clk) disable iff (!rst_n) space == (filled != 2'd2));

  a_taken_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> filled != '0);

  // Check every committed MB is taken exactly once: none lost, none twice
  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) commits == takens + TALLY_W'(filled));

  // Check MBs are coded in raster order from the frame start
  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_taken && frame_open |-> header_addr == next_addr);

  a_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n) taken_last |-> taken);

  // Check codes: held until taken, right-aligned and at most 32 bits
  a_code_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_valid && !bits_ready |=> bits_valid && $stable(
      bits_op
  ) && $stable(
      bits_code
  ) && $stable(
      bits_length
  ) && $stable(
      bits_first_mb
  ) && $stable(
      bits_mb_end
  ));

  a_code_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      bits_valid && (bits_op == BITS_CODE) |->
      (bits_length <= CODE_LEN_W'(CODE_W)) && ((bits_length == CODE_LEN_W'(CODE_W))
      || ((bits_code >> bits_length) == '0)));

  // Check levels stay within the clamp that keeps level_prefix at most 15
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) block_load |-> levels_in_range);

  // Check the header's count of a coded 4x4 block matches its levels
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_load && block_counted |-> nonzero == block_count);

  // Check a primed set is full, since the block coder's output valid relies on it
  a_primed_full :
  assert property (@(posedge clk) disable iff (!rst_n) emit_primed |-> emit_full);
endmodule
