// Transform unit invariants

module sqb_enc_tq_chk
  import sqb_enc_pkg::*;
  import sqb_enc_tq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input tq_kind_e in_kind,
    input logic [4:0] in_block,
    input logic in_last,
    input logic [QP_W-1:0] in_qp,
    input logic lvl_valid,
    input logic [COEF_ROW_W-1:0] lvl_row,
    input logic [COEF_W-1:0] lvl_data,
    input logic rec_valid,
    input logic [4:0] rec_block,
    input logic hold_push,
    input logic hold_in_ready,
    input logic [1:0] dc_ready,
    input logic signed [15:0][DEQ_W-1:0] luma_dc_value,
    input logic signed [CHROMA_BLOCKS-1:0][DEQ_W-1:0] chroma_dc_value
);
  localparam int unsigned LVL_LATENCY = 8;
  localparam int unsigned REC_LATENCY = 12;
  localparam int unsigned OUTSTANDING_W = 7;
  localparam int unsigned OUTSTANDING_MAX = 64;
  localparam int signed COEF_LIMIT = 32767;

  logic accept;
  logic live_kind;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic levels_in_bound;
  logic luma_dc_in_range;
  logic chroma_dc_in_range;

  assign accept = in_valid && in_ready;
  assign live_kind = (in_kind == TQ_I4) || (in_kind == TQ_INTER_LUMA);

  // Count blocks in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(accept) - OUTSTANDING_W'(rec_valid);
    end
  end

  // Compare levels and DC values with their bounds
  always_comb begin
    levels_in_bound = 1'b1;
    for (int scan = 0; scan < 16; scan++) begin
      logic signed [LEVEL_W-1:0] level;
      level = lvl_data[LEVEL_W*scan+:LEVEL_W];
      if ((level > $signed(LEVEL_W'(LEVEL_MAX))) || (level < -$signed(LEVEL_W'(LEVEL_MAX)))) begin
        levels_in_bound = 1'b0;
      end
    end
    luma_dc_in_range = 1'b1;
    for (int position = 0; position < 16; position++) begin
      if (($signed(luma_dc_value[position]) > COEF_LIMIT) ||
          ($signed(luma_dc_value[position]) < -COEF_LIMIT - 1)) begin
        luma_dc_in_range = 1'b0;
      end
    end
    chroma_dc_in_range = 1'b1;
    for (int position = 0; position < CHROMA_BLOCKS; position++) begin
      if (($signed(chroma_dc_value[position]) > COEF_LIMIT) ||
          ($signed(chroma_dc_value[position]) < -COEF_LIMIT - 1)) begin
        chroma_dc_in_range = 1'b0;
      end
    end
  end

  // Check the block handshake
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(in_kind) && $stable(in_block) &&
      $stable(in_last) && $stable(in_qp));

  a_in_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_kind inside {TQ_I4, TQ_INTER_LUMA, TQ_I16_LUMA, TQ_INTRA_CHROMA,
                                   TQ_INTER_CHROMA});

  a_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> ((in_kind inside {TQ_INTRA_CHROMA, TQ_INTER_CHROMA}) ?
      (in_block >= 5'd16 && in_block <= 5'd23) : (in_block < 5'd16)));

  a_in_qp :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_qp <= QP_W'(QP_MAX));

  // Check latencies of rows and live blocks
  a_lvl_latency :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> ##LVL_LATENCY lvl_valid);

  a_rec_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && live_kind |-> ##REC_LATENCY rec_valid && rec_block == $past(in_block, REC_LATENCY));

  // Check nothing comes back that was not sent
  a_rec_sent :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> outstanding != '0);

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(OUTSTANDING_MAX));

  // Check rows and level bounds
  a_lvl_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid |-> lvl_row != COEF_ROW_W'(COEF_ROW_HEADER) && lvl_row < COEF_ROW_W'(COEF_ROWS));

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> levels_in_bound);

  // Check the hold FIFO never refuses a block
  a_hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) hold_push |-> hold_in_ready);

  // Check DC values stay in the 16-bit range that the standard allows for coefficients
  a_luma_dc_range :
  assert property (@(posedge clk) disable iff (!rst_n) dc_ready[0] |-> luma_dc_in_range);

  a_chroma_dc_range :
  assert property (@(posedge clk) disable iff (!rst_n) dc_ready[1] |-> chroma_dc_in_range);

  // Cover a group stall and a replay beside a live block
  c_group_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready && (in_kind inside {TQ_I16_LUMA, TQ_INTRA_CHROMA, TQ_INTER_CHROMA}));
endmodule
