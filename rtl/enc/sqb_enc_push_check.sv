// Encoder push checks

module sqb_enc_push_check
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  frame_cfg_t   staged,
    output push_reason_e staged_reason
);
  localparam int unsigned ALIGN_BITS = $clog2(BASE_ALIGN);
  localparam int unsigned ROWS_W = 12;
  localparam int unsigned MB_ROWS_W = 8;
  localparam int unsigned EXTENT_W = AXI_AW + ROWS_W;
  localparam int unsigned PLANES = 4;

  // Checks after the full queue, in the order of their reasons
  typedef enum int unsigned {
    CHECK_WIDTH,
    CHECK_HEIGHT,
    CHECK_TYPE,
    CHECK_QP,
    CHECK_FRAME_NUM,
    CHECK_ALIGN,
    CHECK_STRIDE,
    CHECK_OVERLAP,
    CHECK_OUT_SIZE
  } check_e;

  localparam int unsigned CHECKS = 9;

  logic [MB_ROWS_W-1:0] mb_rows;
  logic [1:0][1:0][MB_ROWS_W-1:0] mb_rows_q;
  logic [PLANES-1:0][AXI_AW-1:0] plane_base;
  logic [1:0][AXI_AW-1:0] stride_q;
  logic [1:0][1:0][1:0][AXI_AW/2+3:0] partial;
  logic [1:0][AXI_AW/2+MB_ROWS_W-1:0] extent_low;
  logic [1:0][AXI_AW/2+MB_ROWS_W-1:0] extent_high;
  logic [PLANES-1:0][EXTENT_W:0] plane_low;
  logic [PLANES-1:0][EXTENT_W:0] plane_end_q;
  logic overlap;
  logic p_frame;
  logic [CHECKS-1:0] check_fail;
  logic [CHECKS-1:0] check_fail_q;
  logic unused_fields;

  // Ignore the settings that no check reads
  assign unused_fields = ^{staged.idr_pic_id, staged.pps_id, staged.slice_rows, staged.mode_enable,
      staged.intra_penalty, staged.frame_id};

  // Plane extents of REC and REF: stride times rows as two half products
  assign p_frame = (staged.frame_type == FRAME_P);
  assign mb_rows = MB_ROWS_W'((staged.height + DIM_W'(15)) >> 4);

  assign plane_base[0] = staged.rec_luma;
  assign plane_base[1] = staged.rec_chroma;
  assign plane_base[2] = staged.ref_luma;
  assign plane_base[3] = staged.ref_chroma;

  // Register the multiplier operands, one copy of the MB rows a product, so that the products
  // start at flops
  always_ff @(posedge clk) begin
    stride_q[0] <= staged.rec_stride;
    stride_q[1] <= staged.ref_stride;
    mb_rows_q   <= {4{mb_rows}};
  end

  // A luma plane spans stride * 16 rows per MB row and a chroma plane half of that: the REC and REF
  // stride halves times the MB rows, each as two products of four rows' bits, then their sum
  always_ff @(posedge clk) begin
    for (int frame_index = 0; frame_index < 2; frame_index++) begin
      for (int half = 0; half < 2; half++) begin
        for (int nibble = 0; nibble < 2; nibble++) begin
          partial[frame_index][half][nibble] <=
              stride_q[frame_index][AXI_AW/2*half+:AXI_AW/2] *
              mb_rows_q[frame_index][half][4*nibble+:4];
        end
      end
      extent_low[frame_index] <= (AXI_AW / 2 + MB_ROWS_W)'(partial[frame_index][0][0]) +
          ((AXI_AW / 2 + MB_ROWS_W)'(partial[frame_index][0][1]) << 4);
      extent_high[frame_index] <= (AXI_AW / 2 + MB_ROWS_W)'(partial[frame_index][1][0]) +
          ((AXI_AW / 2 + MB_ROWS_W)'(partial[frame_index][1][1]) << 4);
    end
  end

  // Add the base and the two shifted half products in two stages
  always_ff @(posedge clk) begin
    for (int plane = 0; plane < PLANES; plane++) begin
      logic [2:0] shift;
      shift = plane[0] ? 3'd3 : 3'd4;
      plane_low[plane] <= (EXTENT_W + 1)'(plane_base[plane]) +
          ((EXTENT_W + 1)'(extent_low[plane>>1]) << shift);
      plane_end_q[plane] <= plane_low[plane] +
          ((EXTENT_W + 1)'(extent_high[plane>>1]) << (AXI_AW / 2 + 32'(shift)));
    end
  end

  // Half-open intervals meet when each starts before the other ends
  always_comb begin
    overlap = 1'b0;
    for (int rec = 0; rec < 2; rec++) begin
      for (int ref_plane = 2; ref_plane < PLANES; ref_plane++) begin
        if (((EXTENT_W + 1)'(plane_base[rec]) < plane_end_q[ref_plane]) &&
            ((EXTENT_W + 1)'(plane_base[ref_plane]) < plane_end_q[rec])) begin
          overlap = 1'b1;
        end
      end
    end
  end

  // Checks on the staged registers
  always_comb begin
    logic unaligned;
    logic short;
    unaligned = (|{staged.src_luma[ALIGN_BITS-1:0], staged.src_chroma[ALIGN_BITS-1:0],
        staged.src_stride[ALIGN_BITS-1:0], staged.rec_luma[ALIGN_BITS-1:0],
        staged.rec_chroma[ALIGN_BITS-1:0], staged.rec_stride[ALIGN_BITS-1:0],
        staged.out_base[ALIGN_BITS-1:0]}) ||
        (p_frame && (|{staged.ref_luma[ALIGN_BITS-1:0], staged.ref_chroma[ALIGN_BITS-1:0],
        staged.ref_stride[ALIGN_BITS-1:0]})) ||
        (staged.side_enable && (staged.side_base[ALIGN_BITS-1:0] != '0));
    short = (staged.src_stride < AXI_AW'(staged.width)) ||
        (staged.rec_stride < AXI_AW'(staged.width)) ||
        (p_frame && (staged.ref_stride < AXI_AW'(staged.width)));

    check_fail[CHECK_WIDTH] = (staged.width[3:0] != '0) || (staged.width < DIM_W'(MIN_WIDTH)) ||
        (staged.width > DIM_W'(MAX_WIDTH));
    check_fail[CHECK_HEIGHT] = staged.height[0] || (staged.height < DIM_W'(MIN_HEIGHT)) ||
        (staged.height > DIM_W'(MAX_HEIGHT));
    check_fail[CHECK_TYPE] = (2'(staged.frame_type) == 2'd3);
    check_fail[CHECK_QP] = (staged.qp > QP_W'(QP_MAX)) ||
        ($signed(staged.chroma_qp_offset) < CHROMA_OFFSET_W'(CHROMA_OFFSET_MIN)) ||
        ($signed(staged.chroma_qp_offset) > CHROMA_OFFSET_W'(CHROMA_OFFSET_MAX));
    check_fail[CHECK_FRAME_NUM] = (staged.log2_max_frame_num < 5'd4) || (staged.log2_max_frame_num > 5'd16) ||
        ((32'(staged.frame_num) >> staged.log2_max_frame_num) != '0) ||
        ((staged.frame_type == FRAME_IDR) && (staged.frame_num != '0));
    check_fail[CHECK_ALIGN] = unaligned;
    check_fail[CHECK_STRIDE] = short;
    check_fail[CHECK_OVERLAP] = p_frame && overlap;
    check_fail[CHECK_OUT_SIZE] = (staged.out_size < AXI_AW'(BASE_ALIGN));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_fail_q <= '0;
    end else begin
      check_fail_q <= check_fail;
    end
  end

  always_comb begin
    staged_reason = PUSH_OK;
    if (check_fail_q[CHECK_WIDTH]) begin
      staged_reason = PUSH_WIDTH;
    end else if (check_fail_q[CHECK_HEIGHT]) begin
      staged_reason = PUSH_HEIGHT;
    end else if (check_fail_q[CHECK_TYPE]) begin
      staged_reason = PUSH_TYPE;
    end else if (check_fail_q[CHECK_QP]) begin
      staged_reason = PUSH_QP;
    end else if (check_fail_q[CHECK_FRAME_NUM]) begin
      staged_reason = PUSH_FRAME_NUM;
    end else if (check_fail_q[CHECK_ALIGN]) begin
      staged_reason = PUSH_ALIGN;
    end else if (check_fail_q[CHECK_STRIDE]) begin
      staged_reason = PUSH_STRIDE;
    end else if (check_fail_q[CHECK_OVERLAP]) begin
      staged_reason = PUSH_OVERLAP;
    end else if (check_fail_q[CHECK_OUT_SIZE]) begin
      staged_reason = PUSH_OUT_SIZE;
    end
  end
endmodule
