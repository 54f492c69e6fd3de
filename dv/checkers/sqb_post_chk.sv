// Post-processing invariants

module sqb_post_chk
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic layer_start,
    input logic score_mode,
    input logic [DIM_W-1:0] out_w,
    input logic [DIM_W-1:0] out_h,
    input logic [GRP_W-1:0] groups,
    input logic sum_valid,
    input logic sum_layer_last,
    input logic credit_ret,
    input logic post_idle,
    input logic queue_push,
    input logic queue_ready,
    input logic dst_valid,
    input logic dst_ready,
    input logic dst_bank,
    input logic [SUB_BANKS-1:0] dst_enable,
    input logic [SUB_BANKS-1:0][LINE_W-1:0] dst_line,
    input logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_mask,
    input logic [10:0] cand_count,
    input logic cand_req_valid,
    input logic cand_req_ready,
    input logic [AXI_AW-1:0] cand_req_addr
);
  localparam logic [WORD_BITS-1:0] LANE_MASK = WORD_BITS'({LANES{1'b1}});

  logic [31:0] pixels_in;
  logic [31:0] credits_out;
  logic [31:0] writes;
  logic last_seen;

  // Check the request queue never overruns
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) queue_push |-> queue_ready);

  // Check the destination request holds while refused
  a_dst_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      dst_valid && !dst_ready |=> dst_valid && $stable(
      dst_enable
  ) && $stable(
      dst_line
  ));

  // Check a candidate write holds its address until taken
  a_cand_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      cand_req_valid && !cand_req_ready |=> cand_req_valid && $stable(
      cand_req_addr
  ));

  // Check the frame count stays under the cap
  a_cand_cap :
  assert property (@(posedge clk) disable iff (!rst_n) cand_count <= 11'(CAND_CAP));

  // Count pixels in and credits out per layer
  always_ff @(posedge clk) begin
    if (!rst_n || flush || layer_start) begin
      pixels_in   <= '0;
      credits_out <= '0;
    end else begin
      pixels_in   <= pixels_in + 32'(sum_valid);
      credits_out <= credits_out + 32'(credit_ret);
    end
  end

  a_credit_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush || layer_start)
      credits_out <= pixels_in);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || flush || layer_start)
      pixels_in - credits_out <= 32'(POST_CREDITS));

`ifndef SYNTHESIS
  // Record the bits each layer writes and flag any bit written twice
  logic [WORD_BITS-1:0] written[logic [LINE_W+3:0]];

  always @(posedge clk) begin
    if (!rst_n || flush || layer_start) begin
      written.delete();
    end else if (dst_valid && dst_ready) begin
      for (int b = 0; b < SUB_BANKS; b++) begin
        if (dst_enable[b]) begin
          logic [LINE_W+3:0] key;
          logic [WORD_BITS-1:0] owned;
          logic [WORD_BITS-1:0] earlier;
          key = {dst_bank, dst_line[b], 3'(b)};
          owned = (dst_mask[b] != '1) ? dst_mask[b] : (score_mode ? '1 : LANE_MASK);
          earlier = written.exists(key) ? written[key] : '0;
          a_written_once :
          assert ((earlier & owned) == '0)
          else
            $error(
                "bank %0d line %0d sub-bank %0d bits %h written twice",
                dst_bank,
                dst_line[b],
                b,
                earlier & owned
            );
          // The record is an associative array, which takes only blocking updates
          /* verilator lint_off BLKSEQ */
          written[key] = earlier | owned;
          /* verilator lint_on BLKSEQ */
        end
      end
    end
  end

  // Count requests and check the finished layer wrote every pixel of every group
  always_ff @(posedge clk) begin
    if (!rst_n || flush || layer_start) begin
      writes <= '0;
      last_seen <= 1'b0;
    end else begin
      writes <= writes + 32'(dst_valid && dst_ready);
      if (sum_valid && sum_layer_last) begin
        last_seen <= 1'b1;
      end
      if (last_seen && post_idle) begin
        a_all_written :
        assert (writes == 32'(out_w) * 32'(out_h) * 32'(score_mode ? 1 : groups))
        else
          $error(
              "layer wrote %0d pixels, expected %0d",
              writes,
              32'(out_w) * 32'(out_h) * 32'(score_mode ? 1 : groups)
          );
        last_seen <= 1'b0;
      end
    end
  end
`endif
endmodule
