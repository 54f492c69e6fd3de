// Encoder candidate costs and choice

module sqb_enc_decide_cost
  import sqb_enc_pkg::*;
#(
    parameter int unsigned CAND_SLOTS = 4,
    parameter int unsigned LAMBDA_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Steps of mode decision
    input  logic setup,
    input  logic set_lambda,
    input  logic drop,
    input  logic start,
    input  logic eval,
    input  logic choose,
    input  logic chroma,
    output logic inter_done,
    output logic chosen,
    output logic chroma_done,

    // Candidates and the vector predictor
    input logic [CAND_SLOTS-1:0] cand_eval,
    input mv_t [CAND_SLOTS-1:0] cand_mv,
    input mv_t mvp,
    input logic [QP_W-1:0] qp,
    output logic [LAMBDA_W-1:0] lambda,

    // Source macroblock
    input logic [  MB_SIZE-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_luma,
    input logic [MB_SIZE/2-1:0][MB_SIZE-1:0][SAMPLE_W-1:0] source_chroma,

    // Candidate predictions
    output logic mc_valid,
    output mv_t mc_mv,
    input logic mc_ready,
    input logic mc_pred_valid,
    input logic [3:0] mc_pred_row,
    input logic [AXI_DW-1:0] mc_pred_data,
    input logic mc_pred_last,

    // Chroma predictions of an intra winner
    output logic chroma_req_valid,
    output logic [1:0] chroma_req_mode,
    input logic intra_ready,
    input logic intra_pred_valid,
    input logic [3:0] intra_pred_row,
    input logic [AXI_DW-1:0] intra_pred_data,
    input logic intra_pred_avail,
    input logic intra_pred_last,

    // Intra costs
    input logic [COST_W-1:0] i16_cost,
    input logic [COST_W-1:0] i4_total,
    input logic i4_evaluated,
    input logic [COST_W-1:0] penalty,

    // Choice
    output logic inter_win,
    output logic i16_win,
    output logic i4_win,
    output mv_t best_mv,
    output logic [COST_W-1:0] best_cost,
    output logic [1:0] chroma_mode
);
  localparam int unsigned CANDIDATES = 3;
  localparam int unsigned SATD_SUM_W = 20;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned TAG_CHROMA = 4;
  localparam int unsigned MVD_CODE_W = MV_W + 2;
  localparam int unsigned TOP_W = 5;
  localparam int unsigned BITS_W = 7;
  localparam int unsigned RATE_W = 14;
  localparam int unsigned CHOICES = 5;
  localparam int unsigned CHOICE_SLOTS = 8;

  // Winner kinds in tie order
  typedef enum logic [2:0] {
    WIN_SKIP_VECTOR,
    WIN_ZERO,
    WIN_EXTERNAL,
    WIN_I16,
    WIN_I4
  } winner_e;

  // Inter candidates
  logic [1:0] issue_cand;
  logic inter_issuing;
  logic [1:0] rx_cand;
  logic [CAND_SLOTS-1:0][1:0] issued;
  logic [1:0] issued_count;
  logic [1:0] rx_slot;
  logic [CAND_SLOTS-1:0][4:0] cand_blocks;
  logic [CAND_SLOTS-1:0][SATD_SUM_W-1:0] cand_satd;
  logic [CAND_SLOTS-1:0] cand_done;

  // Vector costs
  logic [CANDIDATES-1:0][1:0][MV_W:0] mvd;
  logic [CANDIDATES-1:0][1:0][MVD_CODE_W-1:0] mvd_code;
  logic [CANDIDATES-1:0][1:0][TOP_W-1:0] mvd_top;
  logic [CANDIDATES-1:0][BITS_W-1:0] cand_bits;
  logic [CANDIDATES-1:0][RATE_W-1:0] cand_rate;
  logic [CANDIDATES-1:0][COST_W-1:0] cand_cost;

  // First SATD unit
  logic band1_valid;
  logic signed [15:0][8:0] band1_row;
  logic [1:0] band1_index;
  logic [TAG_W-1:0] band1_tag;
  logic blocks1_valid;
  logic signed [15:0][8:0] blocks1;
  logic [1:0] blocks1_column;
  logic [TAG_W-1:0] blocks1_tag;
  logic satd1_valid;
  logic [15:0] satd1;
  logic [TAG_W-1:0] satd1_tag;

  // Chroma mode
  logic chroma_issue_done;
  logic [1:0] chroma_rx_mode;
  logic [3:0] chroma_avail;
  logic [3:0][3:0] chroma_blocks;
  logic [3:0][SATD_SUM_W-1:0] chroma_satd;
  logic [3:0] chroma_done_modes;
  logic [1:0][1:0] pair_mode;
  logic [1:0] pair_avail;
  logic [1:0][SATD_SUM_W-1:0] pair_satd;

  // Choice
  logic [2:0] choose_step;
  logic [CHOICES-1:0][COST_W-1:0] choose_cost;
  logic [CHOICES-1:0] choose_valid;
  logic [CHOICE_SLOTS-1:0][COST_W-1:0] slot_cost;
  logic [CHOICE_SLOTS-1:0] slot_valid;
  logic choose_found;
  winner_e winner;
  logic unused_column;

  // Lambda by QP
  function automatic logic [LAMBDA_W-1:0] lambda_of(logic [QP_W-1:0] value);
    case (value)
      6'd17, 6'd18, 6'd19, 6'd20: return 7'd2;
      6'd21, 6'd22, 6'd23: return 7'd3;
      6'd24, 6'd25: return 7'd4;
      6'd26, 6'd27: return 7'd5;
      6'd28: return 7'd6;
      6'd29, 6'd30: return 7'd7;
      6'd31: return 7'd8;
      6'd32: return 7'd9;
      6'd33: return 7'd10;
      6'd34: return 7'd12;
      6'd35: return 7'd13;
      6'd36: return 7'd15;
      6'd37: return 7'd17;
      6'd38: return 7'd19;
      6'd39: return 7'd21;
      6'd40: return 7'd23;
      6'd41: return 7'd26;
      6'd42: return 7'd30;
      6'd43: return 7'd33;
      6'd44: return 7'd37;
      6'd45: return 7'd42;
      6'd46: return 7'd47;
      6'd47: return 7'd53;
      6'd48: return 7'd59;
      6'd49: return 7'd66;
      6'd50: return 7'd74;
      6'd51: return 7'd83;
      default: return 7'd1;
    endcase
  endfunction

  // Code number plus one of the signed Exp-Golomb code of a vector difference
  function automatic logic [MVD_CODE_W-1:0] code_of(logic signed [MV_W:0] value);
    if (value > 0) begin
      return {value, 1'b0};
    end
    return {-value, 1'b1};
  endfunction

  // Position of the leading one
  function automatic logic [TOP_W-1:0] leading_one(logic [MVD_CODE_W-1:0] value);
    logic [TOP_W-1:0] top;
    top = '0;
    for (int bit_index = 0; bit_index < MVD_CODE_W; bit_index++) begin
      if (value[bit_index]) begin
        top = TOP_W'(bit_index);
      end
    end
    return top;
  endfunction

  // Difference of a source row and a prediction row
  function automatic logic signed [15:0][8:0] row_diff(logic [MB_SIZE-1:0][SAMPLE_W-1:0] source,
                                                       logic [MB_SIZE-1:0][SAMPLE_W-1:0] pred);
    logic signed [15:0][8:0] result;
    for (int index = 0; index < MB_SIZE; index++) begin
      result[index] = 9'({1'b0, source[index]}) - 9'({1'b0, pred[index]});
    end
    return result;
  endfunction

  // Chroma row as eight Cb then eight Cr differences
  function automatic logic signed [15:0][8:0] chroma_diff(logic [MB_SIZE-1:0][SAMPLE_W-1:0] source,
                                                          logic [MB_SIZE-1:0][SAMPLE_W-1:0] pred);
    logic signed [15:0][8:0] result;
    for (int pair = 0; pair < 8; pair++) begin
      result[pair]   = 9'({1'b0, source[2*pair]}) - 9'({1'b0, pred[2*pair]});
      result[8+pair] = 9'({1'b0, source[2*pair+1]}) - 9'({1'b0, pred[2*pair+1]});
    end
    return result;
  endfunction

  assign unused_column = ^blocks1_column;

  // Lambda of the macroblock's QP
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lambda <= 7'd1;
    end else if (set_lambda) begin
      lambda <= lambda_of(qp);
    end
  end

  // Inter evaluation: the candidates' luma predictions in order, on the first SATD unit
  always_ff @(posedge clk) begin
    if (!rst_n || flush || setup) begin
      issue_cand <= '0;
      inter_issuing <= 1'b0;
      issued <= '0;
      issued_count <= '0;
      rx_slot <= '0;
      cand_blocks <= '0;
      cand_satd <= '0;
    end else begin
      if (start) begin
        inter_issuing <= 1'b1;
      end

      // Skip the candidates not evaluated and note the order of the others
      if (inter_issuing) begin
        if (issue_cand == 2'(CANDIDATES)) begin
          inter_issuing <= 1'b0;
        end else if (!cand_eval[issue_cand]) begin
          issue_cand <= issue_cand + 2'd1;
        end else if (mc_ready) begin
          issue_cand <= issue_cand + 2'd1;
          issued[issued_count] <= issue_cand;
          issued_count <= issued_count + 2'd1;
        end
      end
      if (mc_pred_valid && mc_pred_last && eval) begin
        rx_slot <= rx_slot + 2'd1;
      end
      if (satd1_valid && satd1_tag < TAG_W'(CANDIDATES)) begin
        cand_blocks[satd1_tag[1:0]] <= cand_blocks[satd1_tag[1:0]] + 5'd1;
        cand_satd[satd1_tag[1:0]]   <= cand_satd[satd1_tag[1:0]] + SATD_SUM_W'(satd1);
      end
    end
  end

  assign rx_cand = issued[rx_slot];

  always_comb begin
    cand_done = '1;
    for (int index = 0; index < CANDIDATES; index++) begin
      cand_done[index] = !cand_eval[index] || (cand_blocks[index] == 5'd16);
    end
  end

  assign inter_done = &cand_done && !inter_issuing;
  assign mc_valid = inter_issuing && (issue_cand < 2'(CANDIDATES)) && cand_eval[issue_cand];
  assign mc_mv = cand_mv[issue_cand];

  // Vector cost of each candidate over four stages: the differences in the drop count, their code
  // numbers, the leading ones, then the bits. Their product with lambda follows, and it is read
  // only at the choice, many cycles after the drop count.
  always_ff @(posedge clk) begin
    if (drop) begin
      for (int index = 0; index < CANDIDATES; index++) begin
        mvd[index][0] <= (MV_W + 1)'(cand_mv[index].x) - (MV_W + 1)'(mvp.x);
        mvd[index][1] <= (MV_W + 1)'(cand_mv[index].y) - (MV_W + 1)'(mvp.y);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < CANDIDATES; index++) begin
      for (int axis = 0; axis < 2; axis++) begin
        mvd_code[index][axis] <= code_of($signed(mvd[index][axis]));
        mvd_top[index][axis]  <= leading_one(mvd_code[index][axis]);
      end
      cand_bits[index] <= BITS_W'({mvd_top[index][0], 1'b1}) + BITS_W'({mvd_top[index][1], 1'b1}) +
          BITS_W'(1);
      cand_rate[index] <= RATE_W'(lambda) * RATE_W'(cand_bits[index]);
    end
  end

  always_comb begin
    for (int index = 0; index < CANDIDATES; index++) begin
      cand_cost[index] = COST_W'(cand_satd[index]) + COST_W'(cand_rate[index]);
    end
  end

  // First SATD unit: inter rows, then chroma rows
  always_comb begin
    band1_valid = 1'b0;
    band1_row   = '0;
    band1_index = '0;
    band1_tag   = '0;
    if (eval && mc_pred_valid) begin
      band1_valid = 1'b1;
      band1_row   = row_diff(source_luma[mc_pred_row], mc_pred_data);
      band1_index = mc_pred_row[1:0];
      band1_tag   = TAG_W'(rx_cand);
    end else if (chroma && intra_pred_valid) begin
      band1_valid = 1'b1;
      band1_row   = chroma_diff(source_chroma[intra_pred_row[2:0]], intra_pred_data);
      band1_index = intra_pred_row[1:0];
      band1_tag   = TAG_W'(TAG_CHROMA) + TAG_W'(chroma_rx_mode);
    end
  end

  sqb_enc_band #(
      .TAG_W(TAG_W)
  ) u_band1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (band1_valid),
      .in_row    (band1_row),
      .in_index  (band1_index),
      .in_tag    (band1_tag),
      .out_valid (blocks1_valid),
      .out_block (blocks1),
      .out_column(blocks1_column),
      .out_tag   (blocks1_tag)
  );

  sqb_enc_satd #(
      .TAG_W(TAG_W)
  ) u_satd1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (blocks1_valid),
      .in_diff  (blocks1),
      .in_tag   (blocks1_tag),
      .out_valid(satd1_valid),
      .out_satd (satd1),
      .out_tag  (satd1_tag)
  );

  // Choice in tie order: the five costs, then one comparison a cycle, the earlier kept on a tie
  assign slot_cost  = (CHOICE_SLOTS * COST_W)'(choose_cost);
  assign slot_valid = CHOICE_SLOTS'(choose_valid);

  always_ff @(posedge clk) begin
    if (!choose) begin
      choose_step  <= '0;
      choose_found <= 1'b0;
    end else begin
      choose_step <= choose_step + 3'd1;
      if (choose_step == '0) begin
        for (int index = 0; index < CANDIDATES; index++) begin
          choose_cost[index]  <= cand_cost[index];
          choose_valid[index] <= cand_eval[index];
        end
        choose_cost[WIN_I16]  <= i16_cost;
        choose_valid[WIN_I16] <= 1'b1;
        choose_cost[WIN_I4]   <= i4_total + penalty;
        choose_valid[WIN_I4]  <= i4_evaluated;
      end else if (slot_valid[choose_step-3'd1] &&
                   (!choose_found || slot_cost[choose_step-3'd1] < best_cost)) begin
        choose_found <= 1'b1;
        winner <= winner_e'(choose_step - 3'd1);
        best_cost <= slot_cost[choose_step-3'd1];
      end
    end
  end

  assign chosen = (choose_step == 3'(CHOICES));
  assign inter_win = (winner <= WIN_EXTERNAL);
  assign i16_win = (winner == WIN_I16);
  assign i4_win = (winner == WIN_I4);
  assign best_mv = inter_win ? cand_mv[2'(winner)] : '0;

  // Chroma mode of an intra winner: each mode's eight rows on the first SATD unit
  assign chroma_req_valid = chroma && !chroma_issue_done;
  assign chroma_done = &chroma_done_modes;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || choose) begin
      chroma_req_mode <= '0;
      chroma_issue_done <= 1'b0;
      chroma_rx_mode <= '0;
      chroma_avail <= '0;
      chroma_blocks <= '0;
      chroma_satd <= '0;
      chroma_done_modes <= '0;
    end else begin
      if (chroma_req_valid && intra_ready) begin
        chroma_req_mode <= chroma_req_mode + 2'd1;
        if (chroma_req_mode == 2'd3) begin
          chroma_issue_done <= 1'b1;
        end
      end
      if (chroma && intra_pred_valid) begin
        if (intra_pred_row == '0) begin
          chroma_avail[chroma_rx_mode] <= intra_pred_avail;
        end
        if (intra_pred_last) begin
          chroma_rx_mode <= chroma_rx_mode + 2'd1;
        end
      end
      if (satd1_valid && satd1_tag >= TAG_W'(TAG_CHROMA) && satd1_tag < TAG_W'(TAG_CHROMA + 4)) begin
        chroma_blocks[satd1_tag[1:0]] <= chroma_blocks[satd1_tag[1:0]] + 4'd1;
        chroma_satd[satd1_tag[1:0]]   <= chroma_satd[satd1_tag[1:0]] + SATD_SUM_W'(satd1);
        if (chroma_blocks[satd1_tag[1:0]] == 4'd7) begin
          chroma_done_modes[satd1_tag[1:0]] <= 1'b1;
        end
      end
    end
  end

  // Chroma mode of least SATD over the available modes, ties to the lower mode, pairs first
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      logic second;
      second = chroma_avail[2*pair+1] &&
          (!chroma_avail[2*pair] || chroma_satd[2*pair+1] < chroma_satd[2*pair]);
      pair_mode[pair]  <= second ? 2'(2 * pair + 1) : 2'(2 * pair);
      pair_avail[pair] <= chroma_avail[2*pair] || chroma_avail[2*pair+1];
      pair_satd[pair]  <= second ? chroma_satd[2*pair+1] : chroma_satd[2*pair];
    end
  end

  always_ff @(posedge clk) begin
    chroma_mode <= (pair_avail[1] && (!pair_avail[0] || pair_satd[1] < pair_satd[0])) ?
        pair_mode[1] : pair_mode[0];
  end
endmodule
