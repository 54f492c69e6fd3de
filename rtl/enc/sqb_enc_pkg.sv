// Encoder block package

`ifndef SQB_ENC_MAX_WIDTH
`define SQB_ENC_MAX_WIDTH 2048
`endif

package sqb_enc_pkg;

  // Build parameters
  localparam int unsigned MAX_WIDTH = `SQB_ENC_MAX_WIDTH;
  localparam int unsigned MAX_HEIGHT = 2048;
  localparam int unsigned MIN_WIDTH = 16;
  localparam int unsigned MIN_HEIGHT = 16;

  // Frame geometry
  localparam int unsigned MB_SIZE = 16;
  localparam int unsigned DIM_W = 13;
  localparam int unsigned MAX_MB_COLS = MAX_WIDTH / MB_SIZE;
  localparam int unsigned MAX_MB_ROWS = MAX_HEIGHT / MB_SIZE;
  localparam int unsigned MB_COL_W = 7;
  localparam int unsigned MB_ROW_W = 7;
  localparam int unsigned MB_ADDR_W = 14;
  localparam int unsigned GROUP_MBS = 4;
  localparam int unsigned GROUP_BYTES = GROUP_MBS * MB_SIZE;

  // AXI widths
  localparam int unsigned AXIL_AW = 16;
  localparam int unsigned AXIL_DW = 32;
  localparam int unsigned AXI_AW = 32;
  localparam int unsigned AXI_DW = 128;
  localparam int unsigned AXI_IDW = 4;
  localparam int unsigned AXI_STRBW = AXI_DW / 8;
  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BASE_ALIGN = 64;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Register map
  localparam logic [AXIL_AW-1:0] REG_ID = 16'h000;
  localparam logic [AXIL_AW-1:0] REG_CONFIG = 16'h004;
  localparam logic [AXIL_AW-1:0] REG_CTRL = 16'h008;
  localparam logic [AXIL_AW-1:0] REG_STATUS = 16'h00C;
  localparam logic [AXIL_AW-1:0] REG_INT_STATUS = 16'h010;
  localparam logic [AXIL_AW-1:0] REG_INT_ENABLE = 16'h014;
  localparam logic [AXIL_AW-1:0] REG_PUSH = 16'h018;
  localparam logic [AXIL_AW-1:0] REG_PUSH_STATUS = 16'h01C;
  localparam logic [AXIL_AW-1:0] REG_ERR_STATUS = 16'h020;
  localparam logic [AXIL_AW-1:0] REG_ERR_MB = 16'h024;
  localparam logic [AXIL_AW-1:0] REG_DONE_STATUS = 16'h028;
  localparam logic [AXIL_AW-1:0] REG_DONE_BYTES = 16'h02C;
  localparam logic [AXIL_AW-1:0] REG_DONE_SKIP = 16'h030;
  localparam logic [AXIL_AW-1:0] REG_DONE_INTER = 16'h034;
  localparam logic [AXIL_AW-1:0] REG_DONE_I16 = 16'h038;
  localparam logic [AXIL_AW-1:0] REG_DONE_I4 = 16'h03C;
  localparam logic [AXIL_AW-1:0] REG_DONE_PCM = 16'h040;
  localparam logic [AXIL_AW-1:0] REG_DONE_COST = 16'h044;
  localparam logic [AXIL_AW-1:0] REG_PERF_CYCLES = 16'h050;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_FETCH = 16'h054;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_STREAM = 16'h058;
  localparam logic [AXIL_AW-1:0] REG_PERF_DROPPED = 16'h05C;
  localparam logic [AXIL_AW-1:0] REG_FRAME_TYPE = 16'h100;
  localparam logic [AXIL_AW-1:0] REG_FRAME_QP = 16'h104;
  localparam logic [AXIL_AW-1:0] REG_FRAME_NUM = 16'h108;
  localparam logic [AXIL_AW-1:0] REG_FRAME_IDR = 16'h10C;
  localparam logic [AXIL_AW-1:0] REG_FRAME_SLICE = 16'h110;
  localparam logic [AXIL_AW-1:0] REG_FRAME_MODES = 16'h114;
  localparam logic [AXIL_AW-1:0] REG_FRAME_WIDTH = 16'h118;
  localparam logic [AXIL_AW-1:0] REG_FRAME_HEIGHT = 16'h11C;
  localparam logic [AXIL_AW-1:0] REG_FRAME_ID = 16'h120;
  localparam logic [AXIL_AW-1:0] REG_SRC_LUMA = 16'h124;
  localparam logic [AXIL_AW-1:0] REG_SRC_CHROMA = 16'h128;
  localparam logic [AXIL_AW-1:0] REG_SRC_STRIDE = 16'h12C;
  localparam logic [AXIL_AW-1:0] REG_REF_LUMA = 16'h130;
  localparam logic [AXIL_AW-1:0] REG_REF_CHROMA = 16'h134;
  localparam logic [AXIL_AW-1:0] REG_REF_STRIDE = 16'h138;
  localparam logic [AXIL_AW-1:0] REG_REC_LUMA = 16'h13C;
  localparam logic [AXIL_AW-1:0] REG_REC_CHROMA = 16'h140;
  localparam logic [AXIL_AW-1:0] REG_REC_STRIDE = 16'h144;
  localparam logic [AXIL_AW-1:0] REG_SIDE_BASE = 16'h148;
  localparam logic [AXIL_AW-1:0] REG_SIDE_CTRL = 16'h14C;
  localparam logic [AXIL_AW-1:0] REG_OUT_BASE = 16'h150;
  localparam logic [AXIL_AW-1:0] REG_OUT_SIZE = 16'h154;

  localparam logic [31:0] ID_VALUE = 32'h5145_4E43;
  localparam logic [3:0] MODE_ENABLE_RESET = 4'hF;

  // Interrupt bits
  localparam int unsigned INT_FRAME_DONE = 0;
  localparam int unsigned INT_FRAME_ERROR = 1;
  localparam int unsigned INT_PUSH_REFUSED = 2;
  localparam int unsigned INT_ABORT_DONE = 3;
  localparam int unsigned INT_BITS = 4;

  // Mode enables
  localparam int unsigned MODE_I4_IFRAME = 0;
  localparam int unsigned MODE_I4_PFRAME = 1;
  localparam int unsigned MODE_I16 = 2;
  localparam int unsigned MODE_EXTERNAL = 3;

  // Frame types
  typedef enum logic [1:0] {
    FRAME_IDR = 2'd0,
    FRAME_I   = 2'd1,
    FRAME_P   = 2'd2
  } frame_type_e;

  // Push refusal reasons
  typedef enum logic [3:0] {
    PUSH_OK        = 4'd0,
    PUSH_FULL      = 4'd1,
    PUSH_WIDTH     = 4'd2,
    PUSH_HEIGHT    = 4'd3,
    PUSH_TYPE      = 4'd4,
    PUSH_QP        = 4'd5,
    PUSH_FRAME_NUM = 4'd6,
    PUSH_ALIGN     = 4'd7,
    PUSH_STRIDE    = 4'd8,
    PUSH_OVERLAP   = 4'd9,
    PUSH_OUT_SIZE  = 4'd10
  } push_reason_e;

  // Memory streams
  typedef enum logic [2:0] {
    STREAM_SIDE = 3'd0,
    STREAM_SRC  = 3'd1,
    STREAM_REF  = 3'd2,
    STREAM_REC  = 3'd3,
    STREAM_OUT  = 3'd4
  } stream_e;

  // Quantizer
  localparam int unsigned QP_W = 6;
  localparam int unsigned QP_MAX = 51;
  localparam int unsigned CHROMA_OFFSET_W = 5;
  localparam int signed CHROMA_OFFSET_MIN = -12;
  localparam int signed CHROMA_OFFSET_MAX = 12;
  localparam int unsigned LEVEL_W = 16;
  localparam int unsigned LEVEL_MAX = 2063;
  localparam int unsigned COST_W = 32;
  localparam int unsigned PENALTY_W = 16;
  localparam int unsigned MB_BIT_LIMIT = 3200;

  // Frame settings as pushed
  typedef struct packed {
    frame_type_e frame_type;
    logic [QP_W-1:0] qp;
    logic signed [CHROMA_OFFSET_W-1:0] chroma_qp_offset;
    logic [15:0] frame_num;
    logic [4:0] log2_max_frame_num;
    logic [15:0] idr_pic_id;
    logic [7:0] pps_id;
    logic [7:0] slice_rows;
    logic [3:0] mode_enable;
    logic [PENALTY_W-1:0] intra_penalty;
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    logic [15:0] frame_id;
    logic [AXI_AW-1:0] src_luma;
    logic [AXI_AW-1:0] src_chroma;
    logic [AXI_AW-1:0] src_stride;
    logic [AXI_AW-1:0] ref_luma;
    logic [AXI_AW-1:0] ref_chroma;
    logic [AXI_AW-1:0] ref_stride;
    logic [AXI_AW-1:0] rec_luma;
    logic [AXI_AW-1:0] rec_chroma;
    logic [AXI_AW-1:0] rec_stride;
    logic [AXI_AW-1:0] side_base;
    logic side_enable;
    logic [AXI_AW-1:0] out_base;
    logic [AXI_AW-1:0] out_size;
  } frame_cfg_t;

  // Vectors in quarter samples
  localparam int unsigned MV_W = 16;
  localparam int signed REACH_X_MIN = -128;
  localparam int signed REACH_X_MAX = 127;
  localparam int signed REACH_Y_MIN = -96;
  localparam int signed REACH_Y_MAX = 95;

  typedef struct packed {
    logic signed [MV_W-1:0] y;
    logic signed [MV_W-1:0] x;
  } mv_t;

  // Side-information record, little-endian in memory
  localparam int unsigned SIDE_BYTES = 8;
  localparam int unsigned SIDE_FLAG_VALID = 0;
  localparam int unsigned SIDE_FLAG_INTRA = 1;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0] flags;
    logic signed [7:0] qp_offset;
    mv_t mv;
  } side_rec_t;

  // Macroblock kinds
  typedef enum logic [2:0] {
    KIND_I4X4  = 3'd0,
    KIND_I16   = 3'd1,
    KIND_PCM   = 3'd2,
    KIND_INTER = 3'd3,
    KIND_SKIP  = 3'd4
  } mb_kind_e;

  // Intra modes
  localparam int unsigned I16_MODES = 4;
  localparam int unsigned I4_MODES = 9;
  localparam int unsigned CHROMA_MODES = 4;
  localparam logic [1:0] I16_VERTICAL = 2'd0;
  localparam logic [1:0] I16_HORIZONTAL = 2'd1;
  localparam logic [1:0] I16_DC = 2'd2;
  localparam logic [1:0] I16_PLANE = 2'd3;
  localparam logic [1:0] CHROMA_DC = 2'd0;
  localparam logic [1:0] CHROMA_HORIZONTAL = 2'd1;
  localparam logic [1:0] CHROMA_VERTICAL = 2'd2;
  localparam logic [1:0] CHROMA_PLANE = 2'd3;
  localparam logic [3:0] I4_DC = 4'd2;

  // Intra prediction requests
  typedef enum logic [1:0] {
    PRED_I16    = 2'd0,
    PRED_CHROMA = 2'd1,
    PRED_I4     = 2'd2
  } pred_kind_e;

  // Transform passes
  typedef enum logic [2:0] {
    TQ_I4           = 3'd0,
    TQ_INTER_LUMA   = 3'd1,
    TQ_I16_LUMA     = 3'd2,
    TQ_INTRA_CHROMA = 3'd3,
    TQ_INTER_CHROMA = 3'd4
  } tq_kind_e;

  // Macroblock position and neighbour availability
  typedef struct packed {
    logic [MB_ADDR_W-1:0] addr;
    logic [MB_COL_W-1:0] mx;
    logic [MB_ROW_W-1:0] my;
    logic first_in_slice;
    logic last_in_slice;
    logic last_in_frame;
    logic avail_a;
    logic avail_b;
    logic avail_c;
    logic avail_d;
  } mb_pos_t;

  // Neighbour macroblock as the line store keeps it
  typedef struct packed {
    logic avail;
    mb_kind_e kind;
    mv_t mv;
    logic [3:0][3:0] edge_modes;
  } nb_info_t;

  // Coefficient buffer: one 256-bit row per 4x4 block of sixteen levels in scan order
  localparam int unsigned COEF_W = 256;
  localparam int unsigned COEF_ROWS = 27;
  localparam int unsigned COEF_ROW_W = 5;
  localparam int unsigned COEF_ROW_HEADER = 0;
  localparam int unsigned COEF_ROW_LUMA = 1;
  localparam int unsigned COEF_ROW_LUMA_DC = 17;
  localparam int unsigned COEF_ROW_CB = 18;
  localparam int unsigned COEF_ROW_CR = 22;
  localparam int unsigned COEF_ROW_CHROMA_DC = 26;
  localparam int unsigned PCM_ROWS = 12;
  localparam int unsigned COUNT_W = 5;

  typedef struct packed {
    logic [1:0] spare;
    logic avail_a;
    logic avail_b;
    logic first_in_slice;
    logic last_in_slice;
    logic last_in_frame;
    logic [MB_ADDR_W-1:0] addr;
    logic [7:0][COUNT_W-1:0] chroma_counts;
    logic [15:0][COUNT_W-1:0] luma_counts;
    logic [QP_W-1:0] qp;
    logic [5:0] cbp;
    mv_t mvd;
    logic [15:0][2:0] rem_i4_mode;
    logic [15:0] prev_i4_flag;
    logic [1:0] chroma_mode;
    logic [1:0] i16_mode;
    mb_kind_e kind;
  } coef_header_t;

  // Entropy coder to stream writer
  typedef enum logic [2:0] {
    BITS_CODE        = 3'd0,
    BITS_SLICE_START = 3'd1,
    BITS_SLICE_END   = 3'd2,
    BITS_ALIGN       = 3'd3,
    BITS_FRAME_END   = 3'd4
  } bits_op_e;

  localparam int unsigned CODE_W = 32;
  localparam int unsigned CODE_LEN_W = 6;

  // Buffers and latencies
  localparam int unsigned STREAM_BEATS = 64;
  localparam int unsigned WINDOW_BANKS = 12;
  localparam int unsigned WINDOW_LUMA_ROWS = 72;
  localparam int unsigned WINDOW_CHROMA_ROWS = 36;
  localparam int unsigned WINDOW_DEPTH = WINDOW_LUMA_ROWS + WINDOW_CHROMA_ROWS;
  localparam int unsigned WINDOW_ABOVE = 26;
  localparam int unsigned WINDOW_CHROMA_ABOVE = 13;
  localparam int unsigned WIN_SAMPLES = 21;
  localparam int unsigned WIN_LATENCY = 4;
  localparam int unsigned SRC_LATENCY = 2;
  localparam int unsigned SAMPLE_W = 8;

endpackage
