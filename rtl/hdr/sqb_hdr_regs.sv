// HDR host registers and frame queue

module sqb_hdr_regs
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic [AXIL_DW/8-1:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AXIL_DW-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,

    // Frame control and curves
    sqb_hdr_queue_if.regs queue,
    sqb_hdr_ctl_if.regs   ctl,
    sqb_hdr_table_if.regs table_bus,

    // Interrupt
    output logic irq
);
  // Register offsets
  localparam logic [AXIL_AW-1:0] REG_ID = 16'h0000;
  localparam logic [AXIL_AW-1:0] REG_CONFIG = 16'h0004;
  localparam logic [AXIL_AW-1:0] REG_CTRL = 16'h0008;
  localparam logic [AXIL_AW-1:0] REG_STATUS = 16'h000C;
  localparam logic [AXIL_AW-1:0] REG_INT_STATUS = 16'h0010;
  localparam logic [AXIL_AW-1:0] REG_INT_ENABLE = 16'h0014;
  localparam logic [AXIL_AW-1:0] REG_PUSH = 16'h0018;
  localparam logic [AXIL_AW-1:0] REG_PUSH_STATUS = 16'h001C;
  localparam logic [AXIL_AW-1:0] REG_ERR_STATUS = 16'h0020;
  localparam logic [AXIL_AW-1:0] REG_DONE_STATUS = 16'h0024;
  localparam logic [AXIL_AW-1:0] REG_PERF_CYCLES = 16'h0030;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_E0 = 16'h0034;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_E1 = 16'h0038;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_E2 = 16'h003C;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_REF = 16'h0040;
  localparam logic [AXIL_AW-1:0] REG_PERF_WAIT_OUT = 16'h0044;
  localparam logic [AXIL_AW-1:0] REG_FRAME_WIDTH = 16'h0100;
  localparam logic [AXIL_AW-1:0] REG_FRAME_HEIGHT = 16'h0104;
  localparam logic [AXIL_AW-1:0] REG_FRAME_MODE = 16'h0108;
  localparam logic [AXIL_AW-1:0] REG_FRAME_ID = 16'h010C;
  localparam logic [AXIL_AW-1:0] REG_E0_BASE = 16'h0110;
  localparam logic [AXIL_AW-1:0] REG_E0_STRIDE = 16'h0114;
  localparam logic [AXIL_AW-1:0] REG_E1_BASE = 16'h0118;
  localparam logic [AXIL_AW-1:0] REG_E1_STRIDE = 16'h011C;
  localparam logic [AXIL_AW-1:0] REG_E2_BASE = 16'h0120;
  localparam logic [AXIL_AW-1:0] REG_E2_STRIDE = 16'h0124;
  localparam logic [AXIL_AW-1:0] REG_REF_BASE = 16'h0128;
  localparam logic [AXIL_AW-1:0] REG_REF_STRIDE = 16'h012C;
  localparam logic [AXIL_AW-1:0] REG_OUT_BASE = 16'h0130;
  localparam logic [AXIL_AW-1:0] REG_OUT_STRIDE = 16'h0134;
  localparam logic [AXIL_AW-1:0] REG_STATS_BASE = 16'h0138;
  localparam logic [AXIL_AW-1:0] REG_E1_RATIO = 16'h013C;
  localparam logic [AXIL_AW-1:0] REG_E2_RATIO = 16'h0140;
  localparam logic [AXIL_AW-1:0] REG_BLACK_R = 16'h0200;
  localparam logic [AXIL_AW-1:0] REG_BLACK_GR = 16'h0204;
  localparam logic [AXIL_AW-1:0] REG_BLACK_GB = 16'h0208;
  localparam logic [AXIL_AW-1:0] REG_BLACK_B = 16'h020C;
  localparam logic [AXIL_AW-1:0] REG_SAT_LEVEL = 16'h0210;
  localparam logic [AXIL_AW-1:0] REG_DARK_LEVEL = 16'h0214;
  localparam logic [AXIL_AW-1:0] REG_SIGMA_K = 16'h0218;

  // Curve banks at 0x1000 and 0x2000, offsets in words within a bank
  localparam int unsigned BANK_SHIFT = 12;
  localparam int unsigned WORD_W = BANK_SHIFT - 2;
  localparam logic [WORD_W-1:0] WEIGHT_WORD = 10'h000;
  localparam logic [WORD_W-1:0] GHOST_WORD = 10'h020;
  localparam logic [WORD_W-1:0] TONE_WORD = 10'h040;
  localparam logic [WORD_W-1:0] SIGMA_WORD = 10'h0C0;
  localparam logic [WORD_W-1:0] MOTION_WORD = 10'h100;

  // Fields
  localparam logic [AXIL_DW-1:0] ID_VALUE = 32'h5148_4452;
  localparam int unsigned INT_BITS = 4;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned EXPOSURES_W = 3;
  localparam int unsigned ALIGN_BITS = $clog2(BEAT_BYTES);
  localparam int unsigned STATS_ALIGN_BITS = $clog2(STATS_ALIGN);
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned CHECKS = 6;

  // Register selected by an access
  typedef enum logic [4:0] {
    KEY_NONE,
    KEY_ID,
    KEY_CONFIG,
    KEY_CTRL,
    KEY_STATUS,
    KEY_INT_STATUS,
    KEY_INT_ENABLE,
    KEY_PUSH,
    KEY_PUSH_STATUS,
    KEY_ERR_STATUS,
    KEY_DONE_STATUS,
    KEY_PERF_CYCLES,
    KEY_PERF_WAIT,
    KEY_PERF_WAIT_OUT,
    KEY_WIDTH,
    KEY_HEIGHT,
    KEY_MODE,
    KEY_FRAME_ID,
    KEY_BASE,
    KEY_STRIDE,
    KEY_STATS_BASE,
    KEY_RATIO,
    KEY_BLACK,
    KEY_SAT_LEVEL,
    KEY_DARK_LEVEL,
    KEY_SIGMA_K,
    KEY_CURVE
  } key_e;

  typedef struct packed {
    key_e key;
    logic [2:0] index;
  } access_t;

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_COMMIT,
    WRITE_RESPOND
  } write_state_e;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_SELECT,
    READ_CURVE,
    READ_RESPOND
  } read_state_e;

  // Push checks after the full queue, in the order of their reasons
  typedef enum int unsigned {
    CHECK_WIDTH,
    CHECK_HEIGHT,
    CHECK_EXPOSURES,
    CHECK_RATIO,
    CHECK_ALIGN,
    CHECK_STRIDE
  } check_e;

  // Listed knot offsets of a curve bank
  function automatic logic curve_listed(logic [WORD_W-1:0] word);
    return (word < WEIGHT_WORD + WORD_W'(MERGE_KNOTS)) ||
        (word >= GHOST_WORD && word < GHOST_WORD + WORD_W'(MERGE_KNOTS)) ||
        (word >= TONE_WORD && word < TONE_WORD + WORD_W'(TONE_KNOTS)) ||
        (word >= SIGMA_WORD && word < SIGMA_WORD + WORD_W'(SIGMA_KNOTS)) ||
        (word >= MOTION_WORD && word < MOTION_WORD + WORD_W'(MOTION_KNOTS));
  endfunction

  // Register map
  function automatic access_t decode(logic [AXIL_AW-1:2] addr);
    access_t access;
    logic [AXIL_AW-1:0] word_addr;
    access = '{key: KEY_NONE, index: '0};
    word_addr = {addr, 2'b00};
    if (addr[AXIL_AW-1:BANK_SHIFT] == 4'd1 || addr[AXIL_AW-1:BANK_SHIFT] == 4'd2) begin
      if (curve_listed(addr[BANK_SHIFT-1:2])) begin
        access.key = KEY_CURVE;
      end
    end else begin
      case (word_addr)
        REG_ID: access.key = KEY_ID;
        REG_CONFIG: access.key = KEY_CONFIG;
        REG_CTRL: access.key = KEY_CTRL;
        REG_STATUS: access.key = KEY_STATUS;
        REG_INT_STATUS: access.key = KEY_INT_STATUS;
        REG_INT_ENABLE: access.key = KEY_INT_ENABLE;
        REG_PUSH: access.key = KEY_PUSH;
        REG_PUSH_STATUS: access.key = KEY_PUSH_STATUS;
        REG_ERR_STATUS: access.key = KEY_ERR_STATUS;
        REG_DONE_STATUS: access.key = KEY_DONE_STATUS;
        REG_PERF_CYCLES: access.key = KEY_PERF_CYCLES;
        REG_PERF_WAIT_E0: access = '{key: KEY_PERF_WAIT, index: STREAM_E0};
        REG_PERF_WAIT_E1: access = '{key: KEY_PERF_WAIT, index: STREAM_E1};
        REG_PERF_WAIT_E2: access = '{key: KEY_PERF_WAIT, index: STREAM_E2};
        REG_PERF_WAIT_REF: access = '{key: KEY_PERF_WAIT, index: STREAM_REF};
        REG_PERF_WAIT_OUT: access.key = KEY_PERF_WAIT_OUT;
        REG_FRAME_WIDTH: access.key = KEY_WIDTH;
        REG_FRAME_HEIGHT: access.key = KEY_HEIGHT;
        REG_FRAME_MODE: access.key = KEY_MODE;
        REG_FRAME_ID: access.key = KEY_FRAME_ID;
        REG_E0_BASE: access = '{key: KEY_BASE, index: STREAM_E0};
        REG_E0_STRIDE: access = '{key: KEY_STRIDE, index: STREAM_E0};
        REG_E1_BASE: access = '{key: KEY_BASE, index: STREAM_E1};
        REG_E1_STRIDE: access = '{key: KEY_STRIDE, index: STREAM_E1};
        REG_E2_BASE: access = '{key: KEY_BASE, index: STREAM_E2};
        REG_E2_STRIDE: access = '{key: KEY_STRIDE, index: STREAM_E2};
        REG_REF_BASE: access = '{key: KEY_BASE, index: STREAM_REF};
        REG_REF_STRIDE: access = '{key: KEY_STRIDE, index: STREAM_REF};
        REG_OUT_BASE: access = '{key: KEY_BASE, index: STREAM_OUT};
        REG_OUT_STRIDE: access = '{key: KEY_STRIDE, index: STREAM_OUT};
        REG_STATS_BASE: access.key = KEY_STATS_BASE;
        REG_E1_RATIO: access = '{key: KEY_RATIO, index: 3'd0};
        REG_E2_RATIO: access = '{key: KEY_RATIO, index: 3'd1};
        REG_BLACK_R: access = '{key: KEY_BLACK, index: 3'd0};
        REG_BLACK_GR: access = '{key: KEY_BLACK, index: 3'd1};
        REG_BLACK_GB: access = '{key: KEY_BLACK, index: 3'd2};
        REG_BLACK_B: access = '{key: KEY_BLACK, index: 3'd3};
        REG_SAT_LEVEL: access.key = KEY_SAT_LEVEL;
        REG_DARK_LEVEL: access.key = KEY_DARK_LEVEL;
        REG_SIGMA_K: access.key = KEY_SIGMA_K;
        default: access.key = KEY_NONE;
      endcase
    end
    return access;
  endfunction

  // Register port state
  write_state_e write_state;
  read_state_e read_state;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [AXIL_AW-1:0] aw_addr;
  logic [AXIL_DW-1:0] w_data;
  logic [AXIL_AW-1:0] ar_addr;
  access_t write_access;
  access_t read_access;
  logic write_bank;
  logic write_start;
  logic write_commit;
  logic write_mapped;
  logic bank_busy;
  logic write_table;
  logic read_table;
  logic [AXIL_DW-1:0] read_value;

  // Frame staging and global settings
  logic [DIM_W-1:0] frame_width;
  logic [DIM_W-1:0] frame_height;
  cfa_e frame_cfa;
  logic [EXPOSURES_W-1:0] frame_exposures;
  logic frame_ref_enable;
  logic frame_bank;
  logic [15:0] frame_id;
  logic [FRAME_STREAMS-1:0][AXI_AW-1:0] frame_base;
  logic [FRAME_STREAMS-1:0][AXI_AW-1:0] frame_stride;
  logic [AXI_AW-1:0] frame_stats_base;
  logic [1:0][RATIO_W-1:0] frame_ratio;
  globals_t globals;

  // Push checks and queue
  logic [FRAME_STREAMS-1:0] stream_used;
  logic [FRAME_STREAMS-1:0] stream_unaligned;
  logic [FRAME_STREAMS-1:0] stream_short;
  logic [CHECKS-1:0] check_fail;
  logic [CHECKS-1:0] check_fail_q;
  push_reason_e staged_reason;
  logic push_request;
  logic take;
  logic [LEVEL_W-1:0] level;
  frame_t staged_frame;
  logic [QUEUE_DEPTH-1:0][$bits(frame_t)-1:0] entries;
  frame_t entry[QUEUE_DEPTH];

  // Control, status and interrupts
  logic ctrl_enable;
  logic ctrl_abort;
  logic ctrl_resume;
  logic [INT_BITS-1:0] int_status;
  logic [INT_BITS-1:0] int_enable;
  logic [3:0] push_status_raw;
  push_reason_e push_status_reason;
  logic [15:0] push_status_id;
  logic err_valid;
  logic [4:0] err_info;
  stream_e err_stream;
  logic [1:0] err_resp;
  logic [15:0] err_id;
  logic [15:0] done_id;
  logic [15:0] done_count;

  logic unused_inputs;

  // Ignore protection and strobes
  assign unused_inputs  = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb};

  // Accept address and data in either order, one write and one read at a time
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready  = rst_n && !w_held;
  assign s_axil_arready = rst_n && !ar_held;
  assign s_axil_bvalid  = rst_n && (write_state == WRITE_RESPOND);
  assign s_axil_rvalid  = rst_n && (read_state == READ_RESPOND);

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr <= s_axil_araddr;
    end
  end

  // Write pipeline: decode into a register, then commit
  assign write_start  = (write_state == WRITE_IDLE) && aw_held && w_held;
  assign write_commit = (write_state == WRITE_COMMIT);
  assign write_mapped = (write_access.key != KEY_NONE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state <= WRITE_IDLE;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
      write_access <= '{key: KEY_NONE, index: '0};
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end

      case (write_state)
        WRITE_IDLE: begin
          if (write_start) begin
            write_access <= decode(aw_addr[AXIL_AW-1:2]);
            write_state  <= WRITE_COMMIT;
          end
        end
        WRITE_COMMIT: begin
          write_state  <= WRITE_RESPOND;
          s_axil_bresp <= RESP_OKAY;
          if (!write_mapped || (write_access.key == KEY_CURVE && bank_busy)) begin
            s_axil_bresp <= RESP_SLVERR;
          end
        end
        WRITE_RESPOND: begin
          if (s_axil_bready) begin
            write_state <= WRITE_IDLE;
            aw_held <= 1'b0;
            w_held <= 1'b0;
          end
        end
        default: write_state <= WRITE_IDLE;
      endcase
    end
  end

  // Refuse a curve write into a bank that the running frame or a queued frame names
  assign write_bank = aw_addr[BANK_SHIFT+1];
  assign bank_busy = (ctl.run_valid && (ctl.run_bank == write_bank)) ||
      ((level != '0) && (entry[0].bank == write_bank)) ||
      ((level == LEVEL_W'(QUEUE_DEPTH)) && (entry[1].bank == write_bank));

  // Share the table port, writes first
  assign write_table = write_commit && (write_access.key == KEY_CURVE) && !bank_busy;
  assign read_table = (read_state == READ_SELECT) && (read_access.key == KEY_CURVE) && !write_table;

  assign table_bus.req_valid = write_table || read_table;
  assign table_bus.req_write = write_table;
  assign table_bus.req_addr = write_table ? aw_addr : ar_addr;
  assign table_bus.req_wdata = w_data;

  // Read pipeline: decode, select into the data register or wait for the curves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      ar_held <= 1'b0;
      read_access <= '{key: KEY_NONE, index: '0};
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end

      case (read_state)
        READ_IDLE: begin
          if (ar_held) begin
            read_access <= decode(ar_addr[AXIL_AW-1:2]);
            read_state  <= READ_SELECT;
          end
        end
        READ_SELECT: begin
          if (read_access.key == KEY_CURVE) begin
            if (read_table) begin
              read_state <= READ_CURVE;
            end
          end else begin
            read_state <= READ_RESPOND;
          end
        end
        READ_CURVE: begin
          if (table_bus.rsp_valid) begin
            read_state <= READ_RESPOND;
          end
        end
        READ_RESPOND: begin
          if (s_axil_rready) begin
            read_state <= READ_IDLE;
            ar_held <= 1'b0;
          end
        end
        default: read_state <= READ_IDLE;
      endcase
    end
  end

  // Load the response in one branch for register and curve reads. Branches on states that never
  // meet leave an x in the equivalence reference for the case of neither.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
    end else if ((read_state == READ_SELECT && read_access.key != KEY_CURVE) ||
                 (read_state == READ_CURVE && table_bus.rsp_valid)) begin
      s_axil_rdata <= (read_state == READ_CURVE) ? table_bus.rsp_rdata : read_value;
      s_axil_rresp <= (read_access.key == KEY_NONE) ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // Read mux
  always_comb begin
    read_value = '0;
    case (read_access.key)
      KEY_ID: read_value = ID_VALUE;
      KEY_CONFIG: begin
        read_value[DIM_W-1:0] = DIM_W'(MAX_WIDTH);
        read_value[23:16] = 8'(STREAM_BEATS);
      end
      KEY_CTRL: read_value[CTRL_ENABLE] = ctrl_enable;
      KEY_STATUS: begin
        read_value[0]   = ctl.busy;
        read_value[1]   = ctl.halted;
        read_value[2]   = ctl.aborting;
        read_value[5:4] = level;
      end
      KEY_INT_STATUS: read_value[INT_BITS-1:0] = int_status;
      KEY_INT_ENABLE: read_value[INT_BITS-1:0] = int_enable;
      KEY_PUSH_STATUS: begin
        read_value[3:0]   = push_status_reason;
        read_value[31:16] = push_status_id;
      end
      KEY_ERR_STATUS: begin
        read_value[2:0] = err_stream;
        read_value[5:4] = err_resp;
        read_value[8] = err_valid;
        read_value[31:16] = err_id;
      end
      KEY_DONE_STATUS: read_value = {done_count, done_id};
      KEY_PERF_CYCLES: read_value = ctl.perf_cycles;
      KEY_PERF_WAIT: read_value = ctl.perf_wait_stream[read_access.index[1:0]];
      KEY_PERF_WAIT_OUT: read_value = ctl.perf_wait_out;
      KEY_WIDTH: read_value[DIM_W-1:0] = frame_width;
      KEY_HEIGHT: read_value[DIM_W-1:0] = frame_height;
      KEY_MODE: begin
        read_value[1:0] = frame_cfa;
        read_value[6:4] = frame_exposures;
        read_value[8]   = frame_ref_enable;
        read_value[12]  = frame_bank;
      end
      KEY_FRAME_ID: read_value[15:0] = frame_id;
      KEY_BASE: begin
        for (int unsigned stream = 0; stream < FRAME_STREAMS; stream++) begin
          read_value |= (read_access.index == 3'(stream)) ? frame_base[stream] : '0;
        end
      end
      KEY_STRIDE: begin
        for (int unsigned stream = 0; stream < FRAME_STREAMS; stream++) begin
          read_value |= (read_access.index == 3'(stream)) ? frame_stride[stream] : '0;
        end
      end
      KEY_STATS_BASE: read_value = frame_stats_base;
      KEY_RATIO: read_value[RATIO_W-1:0] = frame_ratio[read_access.index[0]];
      KEY_BLACK: read_value[PIX_W-1:0] = globals.black[read_access.index[1:0]];
      KEY_SAT_LEVEL: read_value[PIX_W-1:0] = globals.sat_level;
      KEY_DARK_LEVEL: read_value[PIX_W-1:0] = globals.dark_level;
      KEY_SIGMA_K: read_value[SIGMA_K_W-1:0] = globals.sigma_k;
      default: read_value = '0;
    endcase
  end

  // Frame registers and global settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_width <= '0;
      frame_height <= '0;
      frame_cfa <= CFA_RGGB;
      frame_exposures <= '0;
      frame_ref_enable <= 1'b0;
      frame_bank <= 1'b0;
      frame_id <= '0;
      frame_base <= '0;
      frame_stride <= '0;
      frame_stats_base <= '0;
      frame_ratio <= {2{RATIO_W'(RATIO_ONE)}};
      globals.black <= '0;
      globals.sat_level <= PIX_W'(PIX_MAX);
      globals.dark_level <= '0;
      globals.sigma_k <= 8'h20;
    end else if (write_commit) begin
      case (write_access.key)
        KEY_WIDTH: frame_width <= w_data[DIM_W-1:0];
        KEY_HEIGHT: frame_height <= w_data[DIM_W-1:0];
        KEY_MODE: begin
          frame_cfa <= cfa_e'(w_data[1:0]);
          frame_exposures <= w_data[6:4];
          frame_ref_enable <= w_data[8];
          frame_bank <= w_data[12];
        end
        KEY_FRAME_ID: frame_id <= w_data[15:0];
        KEY_BASE: frame_base[write_access.index] <= w_data;
        KEY_STRIDE: frame_stride[write_access.index] <= w_data;
        KEY_STATS_BASE: frame_stats_base <= w_data;
        KEY_RATIO: frame_ratio[write_access.index[0]] <= w_data[RATIO_W-1:0];
        KEY_BLACK: globals.black[write_access.index[1:0]] <= w_data[PIX_W-1:0];
        KEY_SAT_LEVEL: globals.sat_level <= w_data[PIX_W-1:0];
        KEY_DARK_LEVEL: globals.dark_level <= w_data[PIX_W-1:0];
        KEY_SIGMA_K: globals.sigma_k <= w_data[SIGMA_K_W-1:0];
        default: ;
      endcase
    end
  end

  // Evaluate the push checks on the staged registers
  assign stream_used[STREAM_E0]  = 1'b1;
  assign stream_used[STREAM_E1]  = (frame_exposures >= 3'd2);
  assign stream_used[STREAM_E2]  = (frame_exposures == 3'd3);
  assign stream_used[STREAM_REF] = frame_ref_enable;
  assign stream_used[STREAM_OUT] = 1'b1;

  always_comb begin
    for (int stream = 0; stream < FRAME_STREAMS; stream++) begin
      stream_unaligned[stream] = (frame_base[stream][ALIGN_BITS-1:0] != '0) ||
          (frame_stride[stream][ALIGN_BITS-1:0] != '0);
      stream_short[stream] = (frame_stride[stream] < {frame_width, 1'b0});
    end
  end

  assign check_fail[CHECK_WIDTH] = frame_width[0] || (frame_width < DIM_W'(MIN_WIDTH)) ||
      (frame_width > DIM_W'(MAX_WIDTH));
  assign check_fail[CHECK_HEIGHT] = frame_height[0] || (frame_height < DIM_W'(MIN_HEIGHT)) ||
      (frame_height > DIM_W'(MAX_HEIGHT));
  assign check_fail[CHECK_EXPOSURES] = (frame_exposures == '0) || (frame_exposures > 3'd3);
  assign check_fail[CHECK_RATIO] =
      (stream_used[STREAM_E1] && (frame_ratio[0] < RATIO_W'(RATIO_ONE))) ||
      (stream_used[STREAM_E2] && (frame_ratio[1] < RATIO_W'(RATIO_ONE)));
  assign check_fail[CHECK_ALIGN] = |(stream_used & stream_unaligned) ||
      (frame_stats_base[STATS_ALIGN_BITS-1:0] != '0);
  assign check_fail[CHECK_STRIDE] = |(stream_used & stream_short);

  // Register the check results. A push commits at least three cycles after the last
  // staging write, so the registered flags are always those of the staged frame.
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
    end else if (check_fail_q[CHECK_EXPOSURES]) begin
      staged_reason = PUSH_EXPOSURES;
    end else if (check_fail_q[CHECK_RATIO]) begin
      staged_reason = PUSH_RATIO;
    end else if (check_fail_q[CHECK_ALIGN]) begin
      staged_reason = PUSH_ALIGN;
    end else if (check_fail_q[CHECK_STRIDE]) begin
      staged_reason = PUSH_STRIDE;
    end
  end

  assign push_request = write_commit && (write_access.key == KEY_PUSH) && w_data[0];
  assign take = queue.valid && queue.ready;

  // Build the queue entry from the staged frame and the global settings
  always_comb begin
    staged_frame.width = frame_width;
    staged_frame.height = frame_height;
    staged_frame.cfa = frame_cfa;
    staged_frame.exposures = frame_exposures[1:0];
    staged_frame.ref_enable = frame_ref_enable;
    staged_frame.bank = frame_bank;
    staged_frame.frame_id = frame_id;
    staged_frame.base = frame_base;
    staged_frame.stride = frame_stride;
    staged_frame.stats_base = frame_stats_base;
    staged_frame.ratio = frame_ratio;
    staged_frame.globals = globals;
  end

  // Queue, control pulses, interrupts and frame results
  sqb_frame_queue #(
      .ENTRY_W ($bits(frame_t)),
      .DEPTH   (QUEUE_DEPTH),
      .REASON_W(4),
      .ERROR_W (5)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_request      (push_request),
      .staged_reason     (staged_reason),
      .staged_id         (frame_id),
      .staged_entry      (staged_frame),
      .push_status_reason(push_status_raw),
      .push_status_id    (push_status_id),
      .take              (take),
      .level             (level),
      .entries           (entries),
      .ctrl_write        (write_commit && write_access.key == KEY_CTRL),
      .int_enable_write  (write_commit && write_access.key == KEY_INT_ENABLE),
      .int_status_write  (write_commit && write_access.key == KEY_INT_STATUS),
      .write_data        (w_data),
      .ctrl_enable       (ctrl_enable),
      .ctrl_abort        (ctrl_abort),
      .ctrl_resume       (ctrl_resume),
      .int_status        (int_status),
      .int_enable        (int_enable),
      .irq               (irq),
      .frame_done        (ctl.done),
      .frame_error       (ctl.error),
      .abort_done        (ctl.abort_done),
      .error_info        ({ctl.error_stream, ctl.error_resp}),
      .error_id          (ctl.error_id),
      .done_frame_id     (ctl.done_id),
      .err_valid         (err_valid),
      .err_info          (err_info),
      .err_id            (err_id),
      .done_id           (done_id),
      .done_count        (done_count)
  );

  assign push_status_reason = push_reason_e'(push_status_raw);
  assign err_stream = stream_e'(err_info[4:2]);
  assign err_resp = err_info[1:0];

  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      entry[slot] = frame_t'(entries[slot]);
    end
  end

  assign queue.valid = (level != '0);
  assign queue.frame = entry[0];
  assign ctl.enable  = ctrl_enable;
  assign ctl.abort   = ctrl_abort;
  assign ctl.resume  = ctrl_resume;
endmodule
