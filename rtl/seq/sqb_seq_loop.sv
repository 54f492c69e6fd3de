// Sequencer loop nest and issue

module sqb_seq_loop
  import sqb_pkg::*;
#(
    localparam int unsigned CREDIT_W = $clog2(POST_CREDITS + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic   job_start,
    input logic   layer_start,
    input logic   stop,
    // Each consumer of a shared context struct reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input layer_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [1:0] slot_ok,
    input logic spad_ready,
    input logic [15:0] luma_rows,
    input logic credit_ret,
    input logic src_busy,

    output logic issue_valid,
    output issue_t issue_cmd,
    output logic active,
    output logic [STALL_CAUSES-1:0] stall,
    output logic [CREDIT_W-1:0] credits
);
  localparam int unsigned PLANES = 8;
  localparam int unsigned SEG_SHIFT = $clog2(SEGS);
  localparam int unsigned TOP_W = DIM_W + 1;
  localparam int unsigned ROWS_W = 16;
  localparam int unsigned AGE_MAX = 2;

  // Per-layer limits
  logic is_plane;
  logic [CHUNK_W-1:0] chunk_max;
  logic [DIM_W-1:0] ox_max;
  logic [DIM_W-1:0] ox_step;
  logic [DIM_W-1:0] oy_max;
  logic [GRP_W-1:0] group_max;
  logic [CREDIT_W-1:0] credit_need;
  logic [CHUNK_W-1:0] credit_chunk;
  logic [DIM_W-1:0] row_limit;
  logic [1:0] stride;
  logic [1:0] pad;
  logic [DIM_W-1:0] in_h;

  // Loop counters
  logic [GRP_W-1:0] group;
  logic [DIM_W-1:0] oy;
  logic [DIM_W-1:0] ox;
  logic [CHUNK_W-1:0] chunk;
  logic slot;

  // Luma row look-ahead for the row after the current one
  logic [DIM_W-1:0] ahead_oy;
  logic [TOP_W-1:0] ahead_top;
  logic [ROWS_W-1:0] ahead_base;
  logic [DIM_W-1:0] ahead_clamp;
  logic [ROWS_W-1:0] ahead_base_q;
  logic [ROWS_W-1:0] ahead_need;
  logic [1:0] ahead_age;
  logic ahead_ready;
  logic leave_row;
  logic take;
  logic [ROWS_W-1:0] row_need;
  logic row_need_valid;

  // Issue decision
  logic chunk_wrap;
  logic ox_wrap;
  logic oy_wrap;
  logic group_wrap;
  logic row_wrap;
  logic weight_ok;
  logic input_ok;
  logic credit_ok;
  logic bank_ok;
  logic fire;
  logic consume;

  assign chunk_wrap = (chunk == chunk_max);
  assign ox_wrap = (ox == ox_max);
  assign oy_wrap = (oy == oy_max);
  assign group_wrap = (group == group_max);
  assign row_wrap = chunk_wrap && ox_wrap;

  assign weight_ok = slot_ok[slot];
  assign input_ok = spad_ready && (!is_plane || (row_need_valid && (luma_rows >= row_need)));
  assign credit_ok = (chunk != credit_chunk) || (credits >= credit_need);
  assign bank_ok = !src_busy;
  assign fire = active && !stop && weight_ok && input_ok && credit_ok && bank_ok;
  assign consume = fire && (chunk == credit_chunk);

  // Latch layer limits
  // A plane-mode tile takes its credits with its last plane, because its pixels reach
  // post-processing only after that plane. Taking them earlier stalls on the longer round trip.
  always_ff @(posedge clk) begin
    if (layer_start) begin
      is_plane <= (cfg.mode == MODE_PLANE);
      chunk_max <= (cfg.mode == MODE_PLANE) ? CHUNK_W'(PLANES - 1) : cfg.chunks - 1'b1;
      ox_step <= (cfg.mode == MODE_PLANE) ? DIM_W'(SEGS) : DIM_W'(1);
      ox_max <= (cfg.mode == MODE_PLANE) ?
          ((cfg.conv_w - 1'b1) >> SEG_SHIFT) << SEG_SHIFT : cfg.conv_w - 1'b1;
      oy_max <= cfg.conv_h - 1'b1;
      group_max <= cfg.groups - 1'b1;
      credit_need <= (cfg.mode == MODE_PLANE) ? CREDIT_W'(SEGS) : CREDIT_W'(1);
      credit_chunk <= (cfg.mode == MODE_PLANE) ? CHUNK_W'(PLANES - 1) : '0;
      row_limit <= cfg.in_h - 1'b1;
      stride <= cfg.s;
      pad <= cfg.pad;
      in_h <= cfg.in_h;
    end
  end

  // Run the layer
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      active <= 1'b0;
    end else if (layer_start) begin
      active <= 1'b1;
    end else if (fire && row_wrap && oy_wrap && group_wrap) begin
      active <= 1'b0;
    end
  end

  // Step the loop nest
  always_ff @(posedge clk) begin
    if (!rst_n || job_start || stop) begin
      group <= '0;
      oy <= '0;
      ox <= '0;
      chunk <= '0;
      slot <= 1'b0;
    end else if (layer_start) begin
      group <= '0;
      oy <= '0;
      ox <= '0;
      chunk <= '0;
    end else if (fire) begin
      chunk <= chunk_wrap ? '0 : chunk + 1'b1;
      if (chunk_wrap) begin
        ox <= ox_wrap ? '0 : ox + ox_step;
      end
      if (row_wrap) begin
        oy <= oy_wrap ? '0 : oy + 1'b1;
      end
      if (row_wrap && oy_wrap) begin
        group <= group + 1'b1;
        slot  <= !slot;
      end
    end
  end

  // Drive the issue command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      issue_cmd.group <= group;
      issue_cmd.slot <= slot;
      issue_cmd.ox <= ox;
      issue_cmd.oy <= oy;
      issue_cmd.chunk <= chunk;
      issue_cmd.first <= (chunk == '0);
      issue_cmd.last <= chunk_wrap;
      issue_cmd.group_last <= row_wrap && oy_wrap;
      issue_cmd.layer_last <= row_wrap && oy_wrap && group_wrap;
    end
  end

  // Count post credits
  always_ff @(posedge clk) begin
    if (!rst_n || layer_start) begin
      credits <= CREDIT_W'(POST_CREDITS);
    end else begin
      credits <= credits - (consume ? credit_need : '0) + CREDIT_W'(credit_ret);
    end
  end

  // Step the look-ahead row. It moves one row ahead of the loop whenever the
  // loop leaves a row, and its need settles two cycles later, well inside the
  // eight cycles of a plane-mode tile.
  assign ahead_ready = (ahead_age == AGE_MAX[1:0]);
  assign leave_row = fire && row_wrap;
  assign take = ahead_ready && (leave_row || !row_need_valid);

  always_ff @(posedge clk) begin
    if (layer_start) begin
      ahead_oy   <= '0;
      ahead_top  <= TOP_W'(cfg.pad);
      ahead_base <= '0;
    end else if (take) begin
      if (ahead_oy == oy_max) begin
        ahead_oy   <= '0;
        ahead_top  <= TOP_W'(pad);
        ahead_base <= ahead_base + ROWS_W'(in_h);
      end else begin
        ahead_oy  <= ahead_oy + 1'b1;
        ahead_top <= ahead_top + TOP_W'(stride);
      end
    end
  end

  // Clamp to the last frame row and add the pass base
  always_ff @(posedge clk) begin
    ahead_clamp  <= (ahead_top > TOP_W'(row_limit)) ? row_limit : ahead_top[DIM_W-1:0];
    ahead_base_q <= ahead_base;
    ahead_need   <= ROWS_W'(ahead_clamp) + ahead_base_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || layer_start || take) begin
      ahead_age <= '0;
    end else if (!ahead_ready) begin
      ahead_age <= ahead_age + 1'b1;
    end
  end

  // Take the look-ahead need as the loop enters each row
  always_ff @(posedge clk) begin
    if (!rst_n || layer_start) begin
      row_need_valid <= 1'b0;
    end else if (take) begin
      row_need_valid <= 1'b1;
    end else if (leave_row) begin
      row_need_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      row_need <= ahead_need;
    end
  end

  // Record the first blocking cause
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall <= '0;
    end else begin
      stall <= '0;
      if (active && !stop && !fire) begin
        if (!weight_ok) stall[STALL_WEIGHT] <= 1'b1;
        else if (!input_ok) stall[STALL_INPUT] <= 1'b1;
        else if (!credit_ok) stall[STALL_CREDIT] <= 1'b1;
        else stall[STALL_BANK] <= 1'b1;
      end
    end
  end
endmodule
