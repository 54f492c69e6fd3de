// Threshold slots and compare

module sqb_post_thresh
  import sqb_pkg::*;
#(
    localparam int unsigned SCORE_LANES = (LANES < 16) ? LANES : 16,
    localparam int unsigned SCORE_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic score_mode,
    input logic cand_enable,
    input logic [8:0] cout,
    input logic [DIM_W-1:0] conv_w,
    input logic signed [SCORE_W-1:0] cand_thresh,
    sqb_sum_if.post sum,
    sqb_wload_if.unit tload,
    sqb_tbl_rd_if.client thr_rd,
    output logic out_valid,
    output logic [DIM_W-1:0] out_x,
    output logic [DIM_W-1:0] out_y,
    output logic [GRP_W-1:0] out_group,
    output logic out_drop,
    output logic out_cand,
    output logic [LANES-1:0] out_bits,
    output logic [SCORE_LANES-1:0][SCORE_W-1:0] out_scores,
    output logic busy
);
  localparam int unsigned LANE_W = $clog2(LANES + 1);
  localparam int unsigned SUM_W = ACC_W + 1;

  typedef struct packed {
    logic flip;
    logic [ACC_W-1:0] level;
  } thr_entry_t;

  thr_entry_t slots[2][LANES];
  logic load_active;
  logic load_start;
  logic load_done;
  logic load_slot;
  logic [THR_AW-1:0] load_addr;
  logic [LANE_W-1:0] issue_count;
  logic [LANE_W-1:0] write_count;
  logic [1:0] loaded;
  logic [1:0] released;

  logic a_valid;
  logic [DIM_W-1:0] a_x;
  logic [DIM_W-1:0] a_y;
  logic [GRP_W-1:0] a_group;
  logic a_drop;
  logic [LANES-1:0] a_bits;
  logic [SCORE_LANES-1:0][SCORE_W-1:0] a_scores;
  logic signed [LANES-1:0][ACC_W-1:0] lane_sum;
  logic [1:0][LANES-1:0] slot_bits;
  logic [1:0][SCORE_LANES-1:0][SCORE_W-1:0] slot_scores;

  // Accept a threshold load
  assign tload.ready = !load_active && !flush;
  assign tload.loaded = loaded;
  assign tload.released = released;

  // Run one load at a time
  assign load_start = tload.valid && tload.ready;
  assign load_done = load_active && thr_rd.rvalid && (write_count == LANE_W'(LANES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      load_active <= 1'b0;
      issue_count <= '0;
      write_count <= '0;
      loaded <= '0;
    end else begin
      loaded <= '0;
      if (tload.valid && tload.ready) begin
        load_active <= 1'b1;
        issue_count <= '0;
        write_count <= '0;
      end else begin
        issue_count <= issue_count + LANE_W'(thr_rd.req);
        write_count <= write_count + LANE_W'(load_active && thr_rd.rvalid);
        if (load_done) begin
          load_active <= 1'b0;
          loaded[load_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      load_slot <= tload.slot;
      load_addr <= tload.thr;
    end else begin
      load_addr <= load_addr + THR_AW'(thr_rd.req);
    end
  end

  // Read one entry per cycle, the index wrapping at the table end
  assign thr_rd.req  = load_active && !flush && (issue_count != LANE_W'(LANES));
  assign thr_rd.addr = load_addr;

  always_ff @(posedge clk) begin
    if (load_active && thr_rd.rvalid) begin
      slots[load_slot][write_count[LANE_W-2:0]] <= thr_entry_t'(thr_rd.rdata);
    end
  end

  assign lane_sum = sum.sum;

  // Compare against thresholds or add the bias, once for each slot
  // The pixel's slot picks a result only at the end, because the slot bit fans out to every
  // lane and would otherwise sit in front of the adders.
  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [LANES-1:0] bits_next;
    logic [SCORE_LANES-1:0][SCORE_W-1:0] scores_next;

    always_comb begin
      for (int l = 0; l < LANES; l++) begin
        logic signed [ACC_W-1:0] value;
        logic signed [ACC_W-1:0] level;
        value = $signed(lane_sum[l]);
        level = $signed(slots[s][l].level);
        bits_next[l] = slots[s][l].flip ? (value <= level) : (value >= level);
      end
      for (int l = 0; l < SCORE_LANES; l++) begin
        logic signed [SUM_W-1:0] biased;
        biased = SUM_W'($signed(lane_sum[l])) + SUM_W'($signed(slots[s][l].level));
        if (9'(l) >= cout) begin
          scores_next[l] = '0;
        end else if (biased > SUM_W'(32767)) begin
          scores_next[l] = 16'h7FFF;
        end else if (biased < -SUM_W'(32768)) begin
          scores_next[l] = 16'h8000;
        end else begin
          scores_next[l] = biased[SCORE_W-1:0];
        end
      end
    end

    assign slot_bits[s]   = bits_next;
    assign slot_scores[s] = scores_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_valid  <= 1'b0;
      released <= '0;
    end else begin
      a_valid  <= sum.valid;
      released <= '0;
      if (sum.valid && sum.tag.group_last) begin
        released[sum.tag.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    a_x <= sum.tag.ox;
    a_y <= sum.tag.oy;
    a_group <= sum.tag.group;
    a_drop <= (sum.tag.ox >= conv_w);
    a_bits <= slot_bits[sum.tag.slot];
    a_scores <= slot_scores[sum.tag.slot];
  end

  // Mark candidates
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_x <= a_x;
    out_y <= a_y;
    out_group <= a_group;
    out_drop <= a_drop;
    out_bits <= a_bits;
    out_scores <= a_scores;
    out_cand <= score_mode && cand_enable && ($signed(a_scores[0]) > cand_thresh);
  end

  assign busy = a_valid || out_valid;
endmodule
