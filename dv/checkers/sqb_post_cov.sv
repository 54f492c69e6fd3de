// Post-processing cover points

module sqb_post_cov
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input layer_t cfg,
    input logic flush,
    input logic sum_valid,
    input pix_tag_t sum_tag,
    input logic signed [LANES-1:0][ACC_W-1:0] sum,
    input logic thr_req,
    input logic [THR_AW-1:0] thr_addr,
    input logic thr_rvalid,
    input logic [THR_BITS-1:0] thr_rdata,
    input logic [10:0] cand_count,
    input logic cand_trunc,
    input logic dst_valid,
    input logic dst_ready,
    input logic [SUB_BANKS-1:0] dst_enable,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_mask
);
  logic tie_flip;
  logic tie_plain;
  logic merge;

`ifndef SYNTHESIS
  // Keep the threshold entries that post-processing has read
  logic [THR_BITS-1:0] entries[THR_ENTRIES];
  logic [THR_ENTRIES-1:0] known;
  logic [THR_AW-1:0] pending[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      known <= '0;
      pending.delete();
    end else begin
      if (thr_rvalid && pending.size() != 0) begin
        entries[pending[0]] <= thr_rdata;
        known[pending[0]] <= 1'b1;
        void'(pending.pop_front());
      end
      if (thr_req) begin
        pending.push_back(thr_addr);
      end
    end
  end

  // Find a thresholded sum equal to its channel's threshold
  always_comb begin
    tie_flip  = 1'b0;
    tie_plain = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      int channel;
      int index;
      channel = int'(sum_tag.group) * int'(LANES) + l;
      index = int'(cfg.thr) + channel;
      if (sum_valid && cfg.mode != MODE_SCORE && channel < int'(cfg.cout) &&
          index < int'(THR_ENTRIES) && known[index] &&
          $signed(sum[l]) == $signed(entries[index][ACC_W-1:0])) begin
        if (entries[index][ACC_W]) begin
          tie_flip = 1'b1;
        end else begin
          tie_plain = 1'b1;
        end
      end
    end
  end
`else
  assign tie_flip  = 1'b0;
  assign tie_plain = 1'b0;
`endif

  // Destination writes that merge into a word shared with another group
  always_comb begin
    merge = 1'b0;
    for (int b = 0; b < SUB_BANKS; b++) begin
      if (dst_enable[b] && dst_mask[b] != '1) begin
        merge = 1'b1;
      end
    end
  end

  // Sums on their threshold
  c_tie_flip :
  cover property (@(posedge clk) disable iff (!rst_n) tie_flip);
  c_tie_no_flip :
  cover property (@(posedge clk) disable iff (!rst_n) tie_plain);

  // Candidate cap and truncation
  c_cand_cap :
  cover property (@(posedge clk) disable iff (!rst_n) cand_count == 11'(CAND_CAP));
  c_cand_trunc :
  cover property (@(posedge clk) disable iff (!rst_n) cand_trunc);

  // A teardown withdraws a destination write that the scratchpad holds off
  c_flush_dst_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) flush && dst_valid && !dst_ready);

  // Read-merge-write of a shared output word
  c_dst_merge :
  cover property (@(posedge clk) disable iff (!rst_n) dst_valid && dst_ready && merge);
endmodule
