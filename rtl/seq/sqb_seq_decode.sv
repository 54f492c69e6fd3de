// Sequencer entry decode and checks

module sqb_seq_decode
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic clear,
    input logic [OPC_BITS-1:0] entry,
    input logic [OPC_AW-1:0] entry_index,
    input logic [2:0] reader_k,
    input logic first,
    input logic [DIM_W-1:0] frame_w,
    input logic [DIM_W-1:0] frame_h,
    input logic prev_dst,
    input logic [8:0] prev_cout,
    input logic [DIM_W-1:0] prev_w,
    input logic [DIM_W-1:0] prev_h,
    input logic [LIN_W:0] prev_pitch,
    input logic [31:0] wt_base,

    output logic busy,
    output logic done,
    output layer_t cfg,
    output reject_e reason
);
  localparam int unsigned STEPS = 9;
  localparam int unsigned CHUNK_SHIFT = $clog2(VEC_WORDS);
  localparam int unsigned LANE_SHIFT = $clog2(LANES);
  localparam int unsigned PITCH_W = LIN_W + 1;
  localparam int unsigned PRODUCT_W = PITCH_W + DIM_W;
  localparam int unsigned WIDE_WINDOW_W = 8;
  localparam int unsigned WIDE_CHUNK_W = WIDE_WINDOW_W - CHUNK_SHIFT + 1;
  localparam logic [8:0] SCORE_COUT_MAX = 9'((LANES < 16) ? LANES : 16);
  localparam logic [OPC_AW-1:0] LAST_ENTRY = OPC_AW'(OPC_ENTRIES - 1);

  // Step token
  logic [STEPS-1:0] step;

  // Captured entry and context
  opc_entry_t ent;
  logic [OPC_AW-1:0] index_q;
  logic [2:0] reader_k_q;
  logic first_q;
  logic prev_dst_q;
  logic [8:0] prev_cout_q;
  logic [DIM_W-1:0] in_w;
  logic [DIM_W-1:0] in_h;
  logic [PITCH_W-1:0] prev_pitch_q;
  logic [31:0] wt_base_q;

  // Input words per pixel, none for the luma plane
  logic [3:0] cin_words;

  assign cin_words = (ent.opcode == OP_CONV_PLANE8) ? 4'd0 : ent.cin[8:5];

  // Step 1 results
  mode_e mode;
  logic is_plane;
  logic bad_opcode;
  logic bad_kernel;
  logic bad_stride;
  logic bad_pool;
  logic bad_cin;
  logic bad_cout;
  logic bad_plane_first;
  logic bad_score_last;
  logic bad_src_dst;
  logic bad_src_chain;
  logic bad_cin_chain;
  logic bad_thr;
  logic bad_no_last;
  logic [3:0] gin;
  logic [3:0] gout;
  logic [GRP_W-1:0] groups;
  logic [WIDE_WINDOW_W-1:0] window;
  logic [DIM_W-1:0] conv_w;
  logic [DIM_W-1:0] conv_h;
  logic [8:0] ring_words;
  logic [2:0] out_reader_k;
  logic [31:0] wt_addr;

  // Step 2 results
  logic bad_window;
  logic [WIDE_CHUNK_W-1:0] chunks;
  logic [DIM_W-1:0] out_w;
  logic [DIM_W-1:0] out_h;
  logic [7:0] ring_pitch;
  logic [2:0] out_phase;
  logic [2:0] in_phase;

  // Steps 3 to 5 results
  logic [PITCH_W-1:0] out_low_pair;
  logic [PITCH_W-1:0] out_high_pair;
  logic [PITCH_W-1:0] in_low_pair;
  logic [PITCH_W-1:0] in_high_pair;
  logic [PITCH_W-1:0] out_span;
  logic [PITCH_W-1:0] in_span;
  logic [PITCH_W-1:0] out_pitch;
  logic [PITCH_W-1:0] in_pitch;
  logic bad_wbuf;

  // Steps 6 to 8 results
  logic [PRODUCT_W-1:0] product_low;
  logic [PRODUCT_W-1:0] product_high;
  logic [PRODUCT_W-1:0] product;
  logic bad_empty;
  logic bad_fit;

  function automatic logic [PITCH_W-1:0] shift_add(input logic [DIM_W-1:0] value,
                                                   input logic [1:0] bits, input int unsigned base);
    logic [PITCH_W-1:0] low;
    logic [PITCH_W-1:0] high;
    low  = bits[0] ? (PITCH_W'(value) << base) : '0;
    high = bits[1] ? (PITCH_W'(value) << (base + 1)) : '0;
    return low + high;
  endfunction

  function automatic logic [2:0] phase_of(input logic [2:0] k, input logic [2:0] g);
    logic [2:0] sum;
    sum = (k[0] ? g : 3'd0) + (k[1] ? {g[1:0], 1'b0} : 3'd0) + (k[2] ? {g[0], 2'b00} : 3'd0);
    return sum;
  endfunction

  // Words to add so that a span ends on the wanted phase modulo eight
  function automatic logic [2:0] phase_pad(input logic [2:0] phase, input logic [2:0] low);
    return phase - low;
  endfunction

  // Advance step token
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step <= '0;
    end else begin
      step <= {step[STEPS-2:0], start};
    end
  end

  assign busy = |step;

  // Capture entry and input context
  always_ff @(posedge clk) begin
    if (start) begin
      ent <= unpack_entry(entry);
      index_q <= entry_index;
      reader_k_q <= reader_k;
      first_q <= first;
      prev_dst_q <= prev_dst;
      prev_cout_q <= prev_cout;
      in_w <= first ? frame_w : prev_w;
      in_h <= first ? frame_h : prev_h;
      prev_pitch_q <= prev_pitch;
      wt_base_q <= wt_base;
    end
  end

  // Check fields and size the layer
  always_ff @(posedge clk) begin
    if (step[0]) begin
      is_plane <= (ent.opcode == OP_CONV_PLANE8);
      unique case (ent.opcode)
        OP_CONV_PLANE8: mode <= MODE_PLANE;
        OP_SCORE: mode <= MODE_SCORE;
        default: mode <= MODE_BIN;
      endcase
      bad_opcode <= !(ent.opcode inside {OP_CONV_PLANE8, OP_CONV_BIN, OP_SCORE});

      unique case (ent.opcode)
        OP_CONV_PLANE8: bad_kernel <= !(ent.k inside {3'd3, 3'd5});
        OP_SCORE: bad_kernel <= !(ent.k inside {3'd1, 3'd3});
        default: bad_kernel <= !(ent.k inside {3'd1, 3'd3, 3'd5});
      endcase
      bad_stride <= (ent.opcode == OP_SCORE) ? (ent.s != 2'd1) : !(ent.s inside {2'd1, 2'd2});
      bad_pool <= (ent.opcode == OP_SCORE) ? (ent.pool != 2'd0) : !(ent.pool inside {2'd0, 2'd2});
      bad_cin <= (ent.opcode != OP_CONV_PLANE8) &&
          ((ent.cin[4:0] != 5'd0) || (ent.cin == 9'd0) || (ent.cin > 9'd256));
      if (ent.opcode == OP_SCORE) begin
        bad_cout <= (ent.cout == 9'd0) || (ent.cout > SCORE_COUT_MAX);
      end else begin
        bad_cout <= (ent.cout[4:0] != 5'd0) || (ent.cout == 9'd0) || (ent.cout > 9'd256);
      end
      bad_plane_first <= (ent.opcode == OP_CONV_PLANE8) && !first_q;
      bad_score_last <= (ent.opcode == OP_SCORE) && !ent.last;
      bad_src_dst <= (ent.opcode != OP_CONV_PLANE8) && (ent.src == ent.dst);
      bad_src_chain <= (ent.opcode != OP_CONV_PLANE8) && !first_q && (ent.src != prev_dst_q);
      bad_cin_chain <= (ent.opcode != OP_CONV_PLANE8) && !first_q && (ent.cin != prev_cout_q);
      bad_thr <= ({1'b0, ent.thr} + 13'(ent.cout)) > 13'(THR_ENTRIES);
      bad_no_last <= (index_q == LAST_ENTRY) && !ent.last;

      // Channel words, groups and window size
      gin <= cin_words;
      gout <= (ent.opcode == OP_SCORE) ? 4'((ent.cout + 9'd1) >> 1) : ent.cout[8:5];
      groups <= GRP_W'((ent.cout + 9'(LANES - 1)) >> LANE_SHIFT);
      unique case (ent.k)
        3'd3: window <= WIDE_WINDOW_W'({cin_words, 3'd0}) + WIDE_WINDOW_W'(cin_words);
        3'd5:
        window <= WIDE_WINDOW_W'({cin_words, 4'd0}) + WIDE_WINDOW_W'({cin_words, 3'd0}) +
            WIDE_WINDOW_W'(cin_words);
        default: window <= WIDE_WINDOW_W'(cin_words);
      endcase

      // Output size before pooling
      conv_w <= (ent.s == 2'd2) ? DIM_W'((in_w + 1'b1) >> 1) : in_w;
      conv_h <= (ent.s == 2'd2) ? DIM_W'((in_h + 1'b1) >> 1) : in_h;
      ring_words <= 9'((in_w + DIM_W'(3)) >> 2);
      out_reader_k <= ent.last ? 3'd1 : reader_k_q;
      wt_addr <= wt_base_q + {7'd0, ent.wt, 5'd0};
    end
  end

  // Pool, chunk count and pitch phases
  always_ff @(posedge clk) begin
    if (step[1]) begin
      bad_window <= !is_plane && (window > WIDE_WINDOW_W'(MAX_WINDOW_WORDS));
      chunks <= is_plane ? WIDE_CHUNK_W'(1) :
          WIDE_CHUNK_W'((window + WIDE_WINDOW_W'(VEC_WORDS - 1)) >> CHUNK_SHIFT);
      out_w <= (ent.pool == 2'd2) ? (conv_w >> 1) : conv_w;
      out_h <= (ent.pool == 2'd2) ? (conv_h >> 1) : conv_h;
      ring_pitch <= 8'(ring_words + 9'(phase_pad(3'd4, ring_words[2:0])));
      out_phase <= phase_of(out_reader_k, gout[2:0]);
      in_phase <= phase_of(ent.k, gin[2:0]);
    end
  end

  // Partial products of width times words per pixel
  always_ff @(posedge clk) begin
    if (step[2]) begin
      bad_wbuf <= !is_plane && (chunks > WIDE_CHUNK_W'(WBUF_ROWS));
      out_low_pair <= shift_add(out_w, gout[1:0], 0);
      out_high_pair <= shift_add(out_w, gout[3:2], 2);
      in_low_pair <= shift_add(in_w, gin[1:0], 0);
      in_high_pair <= shift_add(in_w, gin[3:2], 2);
    end
  end

  always_ff @(posedge clk) begin
    if (step[3]) begin
      out_span <= out_low_pair + out_high_pair;
      in_span  <= in_low_pair + in_high_pair;
    end
  end

  // Round spans up to the pitch phase
  always_ff @(posedge clk) begin
    if (step[4]) begin
      out_pitch <= out_span + PITCH_W'(phase_pad(out_phase, out_span[2:0]));
      if (is_plane) begin
        in_pitch <= PITCH_W'(ring_pitch);
      end else if (first_q) begin
        in_pitch <= in_span + PITCH_W'(phase_pad(in_phase, in_span[2:0]));
      end else begin
        in_pitch <= prev_pitch_q;
      end
    end
  end

  // Bank fit multiply, two stages
  // Split the pitch into bytes so that each stage carries one short multiply or one add.
  always_ff @(posedge clk) begin
    if (step[5]) begin
      product_low  <= PRODUCT_W'(out_h) * PRODUCT_W'(out_pitch[7:0]);
      product_high <= PRODUCT_W'(out_h) * PRODUCT_W'(out_pitch[PITCH_W-1:8]);
    end
    if (step[6]) begin
      product <= product_low + (product_high << 8);
    end
  end

  always_ff @(posedge clk) begin
    if (step[7]) begin
      bad_empty <= (out_w == '0) || (out_h == '0);
      bad_fit   <= (product > PRODUCT_W'(BANK_WORDS));
    end
  end

  // Assemble context and first failing check
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      done <= 1'b0;
    end else begin
      done <= step[8];
    end
  end

  always_ff @(posedge clk) begin
    if (step[8]) begin
      cfg.mode <= mode;
      cfg.index <= index_q;
      cfg.k <= ent.k;
      cfg.s <= ent.s;
      cfg.pad <= ent.k[2:1];
      cfg.pool <= (ent.pool == 2'd2);
      cfg.cin <= is_plane ? 9'd0 : ent.cin;
      cfg.gin <= gin;
      cfg.cout <= ent.cout;
      cfg.gout <= gout;
      cfg.groups <= groups;
      cfg.chunks <= CHUNK_W'(chunks);
      cfg.window_words <= 7'(window);
      cfg.src <= is_plane ? !ent.dst : ent.src;
      cfg.dst <= ent.dst;
      cfg.in_w <= in_w;
      cfg.in_h <= in_h;
      cfg.in_pitch <= in_pitch;
      cfg.conv_w <= conv_w;
      cfg.conv_h <= conv_h;
      cfg.out_w <= out_w;
      cfg.out_h <= out_h;
      cfg.out_pitch <= out_pitch;
      cfg.ring_pitch <= ring_pitch;
      cfg.wt_addr <= wt_addr;
      cfg.thr <= ent.thr[THR_AW-1:0];
      cfg.cand <= ent.cand;
      cfg.last <= ent.last;

      if (bad_opcode) reason <= REJ_OPCODE;
      else if (bad_kernel) reason <= REJ_KERNEL;
      else if (bad_stride) reason <= REJ_STRIDE;
      else if (bad_pool) reason <= REJ_POOL;
      else if (bad_cin) reason <= REJ_CIN;
      else if (bad_cout) reason <= REJ_COUT;
      else if (bad_window) reason <= REJ_WINDOW;
      else if (bad_wbuf) reason <= REJ_WBUF_ROWS;
      else if (bad_plane_first) reason <= REJ_PLANE_NOT_FIRST;
      else if (bad_score_last) reason <= REJ_SCORE_NOT_LAST;
      else if (bad_src_dst) reason <= REJ_SRC_EQ_DST;
      else if (bad_src_chain) reason <= REJ_SRC_CHAIN;
      else if (bad_cin_chain) reason <= REJ_CIN_CHAIN;
      else if (bad_thr) reason <= REJ_THR_RANGE;
      else if (bad_no_last) reason <= REJ_NO_LAST;
      else if (bad_empty) reason <= REJ_EMPTY_MAP;
      else if (bad_fit) reason <= REJ_BANK_FIT;
      else reason <= REJ_NONE;
    end
  end
endmodule
