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

    // Median predictor and P_Skip vector, registered
    output mv_t mvp,
    output mv_t mv_skip
);
  logic unused_modes;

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

  always_ff @(posedge clk) begin
    logic ref_a;
    logic ref_b;
    logic ref_c;
    logic avail_c;
    mv_t  mv_a;
    mv_t  mv_b;
    mv_t  mv_c;
    mv_t  predicted;

    // C falls back to D where C is outside the picture or slice
    ref_a = has_ref(nb_a.avail, nb_a.kind);
    ref_b = has_ref(nb_b.avail, nb_b.kind);
    mv_a  = ref_a ? nb_a.mv : '0;
    mv_b  = ref_b ? nb_b.mv : '0;
    if (nb_c.avail) begin
      avail_c = 1'b1;
      ref_c = has_ref(nb_c.avail, nb_c.kind);
      mv_c = ref_c ? nb_c.mv : '0;
    end else begin
      avail_c = nb_d.avail;
      ref_c = has_ref(nb_d.avail, nb_d.kind);
      mv_c = ref_c ? nb_d.mv : '0;
    end

    // With only A in the picture, B and C take A's vector and reference
    if (!nb_b.avail && !avail_c && nb_a.avail) begin
      ref_b = ref_a;
      ref_c = ref_a;
      mv_b  = mv_a;
      mv_c  = mv_a;
    end

    if (ref_a && !ref_b && !ref_c) begin
      predicted = mv_a;
    end else if (!ref_a && ref_b && !ref_c) begin
      predicted = mv_b;
    end else if (!ref_a && !ref_b && ref_c) begin
      predicted = mv_c;
    end else begin
      predicted.x = median(mv_a.x, mv_b.x, mv_c.x);
      predicted.y = median(mv_a.y, mv_b.y, mv_c.y);
    end
    mvp <= predicted;

    // P_Skip: zero at a missing A or B, or a still A or B with reference 0
    if (!nb_a.avail || !nb_b.avail || (has_ref(
            nb_a.avail, nb_a.kind
        ) && nb_a.mv == '0) || (has_ref(
            nb_b.avail, nb_b.kind
        ) && nb_b.mv == '0)) begin
      mv_skip <= '0;
    end else begin
      mv_skip <= predicted;
    end
  end
endmodule
