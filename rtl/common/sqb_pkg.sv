// Snoqualmie-BNN package

`ifndef SQB_LANES
`define SQB_LANES 16
`endif
`ifndef SQB_VEC_BITS
`define SQB_VEC_BITS 256
`endif
`ifndef SQB_SPAD_DEPTH
`define SQB_SPAD_DEPTH 4096
`endif

package sqb_pkg;

  // Build parameters
  localparam int unsigned LANES = `SQB_LANES;
  localparam int unsigned VEC_BITS = `SQB_VEC_BITS;
  localparam int unsigned SPAD_DEPTH = `SQB_SPAD_DEPTH;

  // Derived sizes
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned SUB_BANKS = 8;
  localparam int unsigned VEC_WORDS = VEC_BITS / WORD_BITS;
  localparam int unsigned SEGS = VEC_BITS / WORD_BITS;
  localparam int unsigned WBUF_ROWS = (16 * 256) / VEC_BITS;
  localparam int unsigned GROUPS_PER_WORD = (LANES >= 32) ? 1 : (32 / LANES);
  localparam int unsigned MAX_GROUPS = 256 / LANES;
  localparam int unsigned MAX_WINDOW_WORDS = 72;
  localparam int unsigned MAX_CHUNKS = (MAX_WINDOW_WORDS + VEC_WORDS - 1) / VEC_WORDS;
  localparam int unsigned BANK_WORDS = SUB_BANKS * SPAD_DEPTH;
  localparam int unsigned LINE_W = $clog2(SPAD_DEPTH);
  localparam int unsigned LIN_W = $clog2(BANK_WORDS);
  localparam int unsigned WROW_W = $clog2(WBUF_ROWS);
  localparam int unsigned GRP_W = $clog2(MAX_GROUPS) + 1;
  localparam int unsigned CHUNK_W = $clog2(MAX_CHUNKS + 1);
  localparam int unsigned VW_W = $clog2(VEC_WORDS + 1);
  localparam int unsigned SEG_CNT_W = 6;

  // Arithmetic widths
  localparam int unsigned ACC_W = 16;
  localparam int signed BIN_SUM_BOUND = 2304;
  localparam int unsigned DIM_W = 11;
  localparam int unsigned MAX_WIDTH = 640;
  localparam int unsigned MAX_HEIGHT = 1023;
  localparam int unsigned POOL_LINE = 320;

  // AXI widths
  localparam int unsigned AXIL_AW = 16;
  localparam int unsigned AXIL_DW = 32;
  localparam int unsigned AXI_AW = 32;
  localparam int unsigned AXI_DW = 128;
  localparam int unsigned AXI_IDW = 4;
  localparam int unsigned AXI_STRBW = AXI_DW / 8;
  localparam int unsigned BEAT_BYTES = AXI_DW / 8;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned REQ_BEATS_W = 10;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Pipeline latencies
  // Cycles from an issue command to its vector at the array input; the
  // gather pads both modes to it and the weight buffer aligns its read to it.
  localparam int unsigned GATHER_LAT = 8;
  // Output pixels that may be in flight between issue and the destination
  // port; post-processing returns one credit per pixel it has retired.
  localparam int unsigned POST_CREDITS = 32;

  // Tables
  localparam int unsigned OPC_ENTRIES = 64;
  localparam int unsigned OPC_BITS = 128;
  localparam int unsigned OPC_AW = 6;
  localparam int unsigned THR_ENTRIES = 2048;
  localparam int unsigned THR_BITS = 17;
  localparam int unsigned THR_AW = 11;

  // Host-visible limits
  localparam int unsigned JOB_RING_MAX = 256;
  localparam int unsigned EVQ_MAX = 4096;
  localparam int unsigned CAND_CAP = 1024;
  localparam int unsigned EVT_FIFO_DEPTH = 8;
  localparam int unsigned DESC_BYTES = 32;
  localparam int unsigned CAND_BYTES = 64;
  localparam int unsigned LUMA_RING_ROWS = 32;

  // Opcodes
  typedef enum logic [3:0] {
    OP_NONE = 4'd0,
    OP_CONV_PLANE8 = 4'd1,
    OP_CONV_BIN = 4'd2,
    OP_SCORE = 4'd3
  } opcode_e;

  typedef enum logic [1:0] {
    MODE_BIN   = 2'd0,
    MODE_PLANE = 2'd1,
    MODE_SCORE = 2'd2
  } mode_e;

  // Event types
  typedef enum logic [1:0] {
    EVT_DONE = 2'd0,
    EVT_JOB_ERROR = 2'd1,
    EVT_ABORTED = 2'd2,
    EVT_REJECTED = 2'd3
  } evt_type_e;

  // Job error sources
  typedef enum logic [3:0] {
    SRC_DESC_READ = 4'd0,
    SRC_LUMA_READ = 4'd1,
    SRC_WEIGHT_READ = 4'd2,
    SRC_CAND_WRITE = 4'd3,
    SRC_DESC_CHECK = 4'd4,
    SRC_FRAME_CLOSED = 4'd5
  } err_src_e;

  // Descriptor faults
  typedef enum logic [3:0] {
    DESC_OK = 4'd0,
    DESC_WIDTH = 4'd1,
    DESC_HEIGHT = 4'd2,
    DESC_TABLE_START = 4'd3,
    DESC_CAND_ALIGN = 4'd4
  } desc_fault_e;

  // Layer reject reasons
  typedef enum logic [4:0] {
    REJ_NONE = 5'd0,
    REJ_OPCODE = 5'd1,
    REJ_KERNEL = 5'd2,
    REJ_STRIDE = 5'd3,
    REJ_POOL = 5'd4,
    REJ_CIN = 5'd5,
    REJ_COUT = 5'd6,
    REJ_WINDOW = 5'd7,
    REJ_WBUF_ROWS = 5'd8,
    REJ_PLANE_NOT_FIRST = 5'd9,
    REJ_SCORE_NOT_LAST = 5'd10,
    REJ_SRC_EQ_DST = 5'd11,
    REJ_SRC_CHAIN = 5'd12,
    REJ_CIN_CHAIN = 5'd13,
    REJ_THR_RANGE = 5'd14,
    REJ_NO_LAST = 5'd15,
    REJ_EMPTY_MAP = 5'd16,
    REJ_BANK_FIT = 5'd17
  } reject_e;

  // DMA clients
  typedef enum logic [2:0] {
    CL_DESC   = 3'd0,
    CL_SLOT   = 3'd1,
    CL_LUMA   = 3'd2,
    CL_WEIGHT = 3'd3,
    CL_EVENT  = 3'd4,
    CL_CAND   = 3'd5
  } client_e;

  // Issue stall causes (one-hot index)
  localparam int unsigned STALL_WEIGHT = 0;
  localparam int unsigned STALL_INPUT = 1;
  localparam int unsigned STALL_CREDIT = 2;
  localparam int unsigned STALL_BANK = 3;
  localparam int unsigned STALL_CAUSES = 4;

  // Opcode entry fields (bit positions in the 128-bit entry)
  localparam int unsigned OPC_OPCODE_LSB = 0;
  localparam int unsigned OPC_K_LSB = 4;
  localparam int unsigned OPC_S_LSB = 7;
  localparam int unsigned OPC_POOL_LSB = 9;
  localparam int unsigned OPC_CIN_LSB = 11;
  localparam int unsigned OPC_COUT_LSB = 20;
  localparam int unsigned OPC_SRC_BIT = 29;
  localparam int unsigned OPC_DST_BIT = 30;
  localparam int unsigned OPC_WT_LSB = 32;
  localparam int unsigned OPC_THR_LSB = 52;
  localparam int unsigned OPC_CAND_BIT = 64;
  localparam int unsigned OPC_LAST_BIT = 65;

  typedef struct packed {
    logic [3:0] opcode;
    logic [2:0] k;
    logic [1:0] s;
    logic [1:0] pool;
    logic [8:0] cin;
    logic [8:0] cout;
    logic src;
    logic dst;
    logic [19:0] wt;
    logic [11:0] thr;
    logic cand;
    logic last;
  } opc_entry_t;

  function automatic opc_entry_t unpack_entry(input logic [OPC_BITS-1:0] raw);
    opc_entry_t e;
    e.opcode = raw[OPC_OPCODE_LSB+:4];
    e.k = raw[OPC_K_LSB+:3];
    e.s = raw[OPC_S_LSB+:2];
    e.pool = raw[OPC_POOL_LSB+:2];
    e.cin = raw[OPC_CIN_LSB+:9];
    e.cout = raw[OPC_COUT_LSB+:9];
    e.src = raw[OPC_SRC_BIT];
    e.dst = raw[OPC_DST_BIT];
    e.wt = raw[OPC_WT_LSB+:20];
    e.thr = raw[OPC_THR_LSB+:12];
    e.cand = raw[OPC_CAND_BIT];
    e.last = raw[OPC_LAST_BIT];
    return e;
  endfunction

  // Job descriptor (eight little-endian words)
  typedef struct packed {
    logic [31:0] frame_base;
    logic [15:0] width;
    logic [15:0] height;
    logic [31:0] line_stride;
    logic [7:0] table_start;
    logic [7:0] scale;
    logic frame_start;
    logic [31:0] cand_base;
  } desc_t;

  function automatic desc_t unpack_desc(input logic [255:0] raw);
    desc_t d;
    d.frame_base = raw[31:0];
    d.width = raw[47:32];
    d.height = raw[63:48];
    d.line_stride = raw[95:64];
    d.table_start = raw[103:96];
    d.scale = raw[111:104];
    d.frame_start = raw[112];
    d.cand_base = raw[159:128];
    return d;
  endfunction

  // Descriptor handed from job fetch to the sequencer
  typedef struct packed {
    desc_t desc;
    logic [7:0] index;
    logic read_err;
    logic [1:0] resp;
    desc_fault_e fault;
  } job_t;

  // Event entry fields
  localparam int unsigned EVT_VALID_BIT = 31;
  localparam int unsigned EVT_WRAP_BIT = 30;
  localparam int unsigned EVT_TYPE_LSB = 28;
  localparam int unsigned EVT_INDEX_LSB = 20;

  function automatic logic [29:0] evt_done(input logic [7:0] index, input logic [10:0] count,
                                           input logic trunc);
    return {EVT_DONE, index, 8'd0, trunc, count};
  endfunction

  function automatic logic [29:0] evt_error(input logic [7:0] index, input err_src_e source,
                                            input logic [1:0] resp, input desc_fault_e fault);
    return {EVT_JOB_ERROR, index, 8'd0, fault, 2'd0, resp, source};
  endfunction

  function automatic logic [29:0] evt_aborted(input logic [7:0] index);
    return {EVT_ABORTED, index, 20'd0};
  endfunction

  function automatic logic [29:0] evt_rejected(input logic [7:0] index, input logic [5:0] entry,
                                               input reject_e reason);
    return {EVT_REJECTED, index, 7'd0, reason, 2'd0, entry};
  endfunction

  // Layer context, stable from layer start to the next layer start
  typedef struct packed {
    mode_e mode;
    logic [5:0] index;
    logic [2:0] k;
    logic [1:0] s;
    logic [1:0] pad;
    logic pool;
    logic [8:0] cin;
    logic [3:0] gin;
    logic [8:0] cout;
    logic [3:0] gout;
    logic [GRP_W-1:0] groups;
    logic [CHUNK_W-1:0] chunks;
    logic [6:0] window_words;
    logic src;
    logic dst;
    logic [DIM_W-1:0] in_w;
    logic [DIM_W-1:0] in_h;
    logic [LIN_W:0] in_pitch;
    logic [DIM_W-1:0] conv_w;
    logic [DIM_W-1:0] conv_h;
    logic [DIM_W-1:0] out_w;
    logic [DIM_W-1:0] out_h;
    logic [LIN_W:0] out_pitch;
    logic [7:0] ring_pitch;
    logic [31:0] wt_addr;
    logic [THR_AW-1:0] thr;
    logic cand;
    logic last;
  } layer_t;

  // Job context, stable for the whole job
  typedef struct packed {
    logic [7:0] index;
    logic [31:0] frame_base;
    logic [31:0] line_stride;
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    logic [7:0] scale;
    logic frame_start;
    logic [31:0] cand_base;
  } job_ctx_t;

  // Issue command, one vector
  typedef struct packed {
    logic [GRP_W-1:0] group;
    logic slot;
    logic [DIM_W-1:0] ox;
    logic [DIM_W-1:0] oy;
    logic [CHUNK_W-1:0] chunk;
    logic first;
    logic last;
    logic group_last;
    logic layer_last;
  } issue_t;

  // Result tag, one output pixel leaving the array
  typedef struct packed {
    logic [GRP_W-1:0] group;
    logic slot;
    logic [DIM_W-1:0] ox;
    logic [DIM_W-1:0] oy;
    logic group_last;
    logic layer_last;
  } pix_tag_t;

  // Map placement: sub-bank of a linear word. Maps with eight words per pixel
  // rotate by the pixel column so that group updates of successive pixels fall
  // on different sub-banks.
  function automatic logic [2:0] map_sub_bank(input logic [LIN_W-1:0] linear, input logic [3:0] g,
                                              input logic [DIM_W-1:0] x);
    return (g == 4'd8) ? (linear[2:0] + x[2:0]) : linear[2:0];
  endfunction

  function automatic logic [LINE_W-1:0] map_line(input logic [LIN_W-1:0] linear);
    return linear[LIN_W-1:3];
  endfunction

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_INT_STATUS = 16'h000C;
  localparam logic [15:0] REG_INT_ENABLE = 16'h0010;
  localparam logic [15:0] REG_JOB_BASE = 16'h0014;
  localparam logic [15:0] REG_JOB_SIZE = 16'h0018;
  localparam logic [15:0] REG_JOB_PROD = 16'h001C;
  localparam logic [15:0] REG_JOB_CONS = 16'h0020;
  localparam logic [15:0] REG_JOB_FETCH = 16'h0024;
  localparam logic [15:0] REG_EVQ_BASE = 16'h0028;
  localparam logic [15:0] REG_EVQ_SIZE = 16'h002C;
  localparam logic [15:0] REG_EVQ_PROD = 16'h0030;
  localparam logic [15:0] REG_FRAME_THRESH = 16'h0034;
  localparam logic [15:0] REG_FRAME_COUNT = 16'h0038;
  localparam logic [15:0] REG_COAL_TIMEOUT = 16'h003C;
  localparam logic [15:0] REG_RETRY = 16'h0040;
  localparam logic [15:0] REG_WT_BASE = 16'h0044;
  localparam logic [15:0] REG_CAND_THRESH = 16'h0048;
  localparam logic [15:0] REG_LAST_ERROR = 16'h004C;
  localparam logic [15:0] REG_DBG_ADDR = 16'h0050;
  localparam logic [15:0] REG_DBG_DATA = 16'h0054;
  localparam logic [15:0] REG_BUILD = 16'h0058;
  localparam logic [15:0] REG_PERF_TOTAL = 16'h0080;
  localparam logic [15:0] REG_PERF_ISSUE = 16'h0084;
  localparam logic [15:0] REG_PERF_STALL_WEIGHT = 16'h0088;
  localparam logic [15:0] REG_PERF_STALL_INPUT = 16'h008C;
  localparam logic [15:0] REG_PERF_STALL_CREDIT = 16'h0090;
  localparam logic [15:0] REG_PERF_STALL_BANK = 16'h0094;
  localparam logic [15:0] REG_PERF_MAX_GAP = 16'h0098;
  localparam logic [15:0] REG_PERF_LAYERS = 16'h009C;
  localparam logic [15:0] REG_PERF_LAYER_BASE = 16'h0100;
  localparam logic [15:0] WIN_OPC_BASE = 16'h1000;
  localparam logic [15:0] WIN_THR_BASE = 16'h2000;

  localparam logic [31:0] BLOCK_ID = 32'h5351_4231;

  // Control register bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_EVQ_RESTART = 2;
  localparam int unsigned CTRL_SOFT_RESET = 3;

  // Status register bits
  localparam int unsigned STAT_BUSY = 0;
  localparam int unsigned STAT_HALTED = 1;
  localparam int unsigned STAT_EVQ_STOPPED = 2;
  localparam int unsigned STAT_EVQ_OVERFLOW = 3;
  localparam int unsigned STAT_FRAME_OPEN = 4;
  localparam int unsigned STAT_SOFT_RESET = 5;

  // Interrupt bits
  localparam int unsigned INT_FRAME = 0;
  localparam int unsigned INT_ERROR = 1;
  localparam int unsigned INT_EVQ_OVERFLOW = 2;
  localparam int unsigned INT_EVQ_FAULT = 3;
  localparam int unsigned INT_BITS = 4;

endpackage
