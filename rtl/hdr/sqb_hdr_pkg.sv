// HDR block package

`ifndef SQB_HDR_MAX_WIDTH
`define SQB_HDR_MAX_WIDTH 2048
`endif

package sqb_hdr_pkg;

  // Build parameters
  localparam int unsigned MAX_WIDTH = `SQB_HDR_MAX_WIDTH;
  localparam int unsigned MAX_HEIGHT = 4096;
  localparam int unsigned MIN_WIDTH = 16;
  localparam int unsigned MIN_HEIGHT = 8;

  // Frame geometry
  localparam int unsigned DIM_W = 13;
  localparam int unsigned X_W = $clog2(MAX_WIDTH + 2);
  localparam int unsigned Y_W = $clog2(MAX_HEIGHT + 2);
  localparam int unsigned BEAT_PIXELS = 8;
  localparam int unsigned ROW_BEATS = MAX_WIDTH / BEAT_PIXELS;
  localparam int unsigned ROW_BEATS_W = $clog2(ROW_BEATS + 1);
  localparam int unsigned LINE_WORDS = MAX_WIDTH / BEAT_PIXELS;
  localparam int unsigned LINE_ADDR_W = $clog2(LINE_WORDS);
  localparam int unsigned WINDOW_ROWS = 5;
  localparam int unsigned LINE_BUFFERS = 4;
  localparam int unsigned FLUSH_COLUMNS = 2;
  localparam int unsigned FLUSH_ROWS = 2;

  // Pixel widths
  localparam int unsigned RAW_W = 16;
  localparam int unsigned PIX_W = 12;
  localparam int unsigned LIN_W = 20;
  localparam int unsigned RATIO_W = 16;
  localparam int unsigned RATIO_ONE = 256;
  localparam int unsigned PIX_MAX = (1 << PIX_W) - 1;

  // Same-colour taps, index 3 * row + column over offsets -2, 0 and +2
  localparam int unsigned TAPS = 9;
  localparam int unsigned CENTRE_TAP = 4;

  // Curves
  localparam int unsigned MERGE_KNOTS = 17;
  localparam int unsigned TONE_KNOTS = 74;
  localparam int unsigned SIGMA_KNOTS = 33;
  localparam int unsigned MOTION_KNOTS = 17;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned WEIGHT_ONE = 256;
  localparam int unsigned GHOST_W = 12;
  localparam int unsigned TONE_W = 12;
  localparam int unsigned SIGMA_W = 12;
  localparam int unsigned INV_SIGMA_W = 16;
  localparam int unsigned ALPHA_W = 7;
  localparam int unsigned ALPHA_ONE = 64;
  localparam int unsigned SIGMA_K_W = 8;
  localparam int unsigned CURVE_BANKS = 2;

  // Statistics
  localparam int unsigned HIST_BINS = 64;
  localparam int unsigned HIST_SHIFT = PIX_W - $clog2(HIST_BINS);
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned STATS_BEATS = 17;
  localparam int unsigned STATS_ALIGN = 512;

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
  localparam int unsigned MAX_OUTSTANDING = 8;
  localparam int unsigned PAGE_BYTES = 4096;

  // Buffers
  localparam int unsigned STREAM_BEATS = 64;
  localparam int unsigned OUT_BEATS = 64;
  localparam int unsigned CREDIT_W = $clog2(OUT_BEATS + 1);

  // Teardown waits this many cycles after the last slot, longer than the pixel pipeline
  localparam int unsigned PIPE_DRAIN = 64;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Streams
  typedef enum logic [2:0] {
    STREAM_E0    = 3'd0,
    STREAM_E1    = 3'd1,
    STREAM_E2    = 3'd2,
    STREAM_REF   = 3'd3,
    STREAM_OUT   = 3'd4,
    STREAM_STATS = 3'd5
  } stream_e;

  localparam int unsigned READ_STREAMS = 4;
  localparam int unsigned FRAME_STREAMS = 5;

  // CFA phase, the colour of pixel (0, 0)
  typedef enum logic [1:0] {
    CFA_RGGB = 2'd0,
    CFA_GRBG = 2'd1,
    CFA_GBRG = 2'd2,
    CFA_BGGR = 2'd3
  } cfa_e;

  // Push refusal reasons
  typedef enum logic [3:0] {
    PUSH_OK        = 4'd0,
    PUSH_FULL      = 4'd1,
    PUSH_WIDTH     = 4'd2,
    PUSH_HEIGHT    = 4'd3,
    PUSH_EXPOSURES = 4'd4,
    PUSH_RATIO     = 4'd5,
    PUSH_ALIGN     = 4'd6,
    PUSH_STRIDE    = 4'd7
  } push_reason_e;

  // Global settings, copied into the queue entry at push
  typedef struct packed {
    logic [3:0][PIX_W-1:0] black;
    logic [PIX_W-1:0] sat_level;
    logic [PIX_W-1:0] dark_level;
    logic [SIGMA_K_W-1:0] sigma_k;
  } globals_t;

  // One queued or running frame; base and stride are indexed by stream_e (E0 to OUT)
  typedef struct packed {
    logic [DIM_W-1:0] width;
    logic [DIM_W-1:0] height;
    cfa_e cfa;
    logic [1:0] exposures;
    logic ref_enable;
    logic bank;
    logic [15:0] frame_id;
    logic [FRAME_STREAMS-1:0][AXI_AW-1:0] base;
    logic [FRAME_STREAMS-1:0][AXI_AW-1:0] stride;
    logic [AXI_AW-1:0] stats_base;
    logic [1:0][RATIO_W-1:0] ratio;
    globals_t globals;
  } frame_t;

  // Slot position: x and y count flush columns and rows too
  typedef struct packed {
    logic [X_W-1:0] x;
    logic [Y_W-1:0] y;
    logic flush;
  } pos_t;

  // Output pixel position
  typedef struct packed {
    logic [X_W-1:0] x;
    logic [Y_W-1:0] y;
  } out_pos_t;

  // Colour channel of a pixel: 0 R, 1 Gr, 2 Gb, 3 B
  function automatic logic [1:0] cfa_channel(cfa_e cfa, logic x0, logic y0);
    return {y0 ^ cfa[1], x0 ^ cfa[0]};
  endfunction

endpackage
