// Encoder vector prediction

module sqb_enc_mvpred
  import sqb_enc_pkg::*;
(
    input logic clk,

    // Neighbours A, B, C and D of the macroblock
    input nb_info_t nb_a,
    input nb_info_t nb_b,
    input nb_info_t nb_c,
    input nb_info_t nb_d,

    // Median predictor and P_Skip vector, three cycles after the neighbours
    output mv_t mvp,
    output mv_t mv_skip
);
  logic unused_modes;
  logic ref_a_q;
  logic ref_b_q;
  logic ref_c_q;
  mv_t  mv_a_q;
  mv_t  mv_b_q;
  mv_t  mv_c_q;
  logic only_a_q;
  logic skip_zero_q;
  mv_t  mv_a_r;
  mv_t  mv_b_r;
  mv_t  mv_c_r;
  logic take_a;
  logic take_b;
  logic take_c;
  logic skip_zero_r;

  assign unused_modes = ^{nb_a.edge_modes, nb_b.edge_modes, nb_c.edge_modes, nb_d.edge_modes};

  // Reference index 0 for an available inter or skip neighbour, -1 otherwise
  function automatic logic has_ref(logic avail, mb_kind_e kind);
    return avail && (kind == KIND_INTER || kind == KIND_SKIP);
  endfunction

  function automatic logic signed [MV_W-1:0] median(
      logic signed [MV_W-1:0] first, logic signed [MV_W-1:0] second, logic signed [MV_W-1:0] third);
    logic signed [MV_W-1:0] low;
    logic signed [MV_W-1:0] high;
    low  = (first < second) ? first : second;
    high = (first < second) ? second : first;
    if (third < low) begin
      return low;
    end else if (third > high) begin
      return high;
    end
    return third;
  endfunction

  // First cycle: references and vectors of A, B and C after the fallbacks
  always_ff @(posedge clk) begin
    logic avail_c;
    ref_a_q <= has_ref(nb_a.avail, nb_a.kind);
    ref_b_q <= has_ref(nb_b.avail, nb_b.kind);
    mv_a_q  <= has_ref(nb_a.avail, nb_a.kind) ? nb_a.mv : '0;
    mv_b_q  <= has_ref(nb_b.avail, nb_b.kind) ? nb_b.mv : '0;
    if (nb_c.avail) begin
      avail_c = 1'b1;
      ref_c_q <= has_ref(nb_c.avail, nb_c.kind);
      mv_c_q  <= has_ref(nb_c.avail, nb_c.kind) ? nb_c.mv : '0;
    end else begin
      avail_c = nb_d.avail;
      ref_c_q <= has_ref(nb_d.avail, nb_d.kind);
      mv_c_q  <= has_ref(nb_d.avail, nb_d.kind) ? nb_d.mv : '0;
    end

    // With only A in the picture, B and C take A's vector and reference
    only_a_q <= !nb_b.avail && !avail_c && nb_a.avail;

    // P_Skip: zero at a missing A or B, or a still A or B with reference 0
    skip_zero_q <= !nb_a.avail || !nb_b.avail || (has_ref(
        nb_a.avail, nb_a.kind
    ) && nb_a.mv == '0) || (has_ref(
        nb_b.avail, nb_b.kind
    ) && nb_b.mv == '0);
  end

  // Second cycle: the fallback to A and the rule's case
  always_ff @(posedge clk) begin
    logic ref_b;
    logic ref_c;
    ref_b = only_a_q ? ref_a_q : ref_b_q;
    ref_c = only_a_q ? ref_a_q : ref_c_q;
    mv_a_r <= mv_a_q;
    mv_b_r <= only_a_q ? mv_a_q : mv_b_q;
    mv_c_r <= only_a_q ? mv_a_q : mv_c_q;
    take_a <= ref_a_q && !ref_b && !ref_c;
    take_b <= !ref_a_q && ref_b && !ref_c;
    take_c <= !ref_a_q && !ref_b && ref_c;
    skip_zero_r <= skip_zero_q;
  end

  // Third cycle: the single reference neighbour's vector or the median
  always_ff @(posedge clk) begin
    mv_t predicted;
    if (take_a) begin
      predicted = mv_a_r;
    end else if (take_b) begin
      predicted = mv_b_r;
    end else if (take_c) begin
      predicted = mv_c_r;
    end else begin
      predicted.x = median(mv_a_r.x, mv_b_r.x, mv_c_r.x);
      predicted.y = median(mv_a_r.y, mv_b_r.y, mv_c_r.y);
    end
    mvp <= predicted;
    mv_skip <= skip_zero_r ? '0 : predicted;
  end
endmodule
