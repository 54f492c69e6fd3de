// Encoder host registers and frame queue

module sqb_enc_regs
  import sqb_enc_pkg::*;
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

    // Frame control and results
    sqb_enc_queue_if.regs queue,
    sqb_enc_ctl_if.regs   ctl,
    sqb_enc_stat_if.regs  stat,

    // Interrupt
    output logic irq
);
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned QUEUE_LEVEL_W = 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned SETTLE_CYCLES = 7;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned MB_KINDS = 5;

  // Register selected by an access
  typedef enum logic [5:0] {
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
    KEY_ERR_MB,
    KEY_DONE_STATUS,
    KEY_DONE_BYTES,
    KEY_DONE_COUNT,
    KEY_DONE_COST,
    KEY_PERF_CYCLES,
    KEY_PERF_WAIT_FETCH,
    KEY_PERF_WAIT_STREAM,
    KEY_PERF_DROPPED,
    KEY_FRAME_TYPE,
    KEY_FRAME_QP,
    KEY_FRAME_NUM,
    KEY_FRAME_IDR,
    KEY_FRAME_SLICE,
    KEY_FRAME_MODES,
    KEY_FRAME_WIDTH,
    KEY_FRAME_HEIGHT,
    KEY_FRAME_ID,
    KEY_ADDRESS,
    KEY_SIDE_CTRL
  } key_e;

  // Byte addresses and strides, in register order from SRC_LUMA
  typedef enum logic [3:0] {
    ADDR_SRC_LUMA,
    ADDR_SRC_CHROMA,
    ADDR_SRC_STRIDE,
    ADDR_REF_LUMA,
    ADDR_REF_CHROMA,
    ADDR_REF_STRIDE,
    ADDR_REC_LUMA,
    ADDR_REC_CHROMA,
    ADDR_REC_STRIDE,
    ADDR_SIDE_BASE,
    ADDR_OUT_BASE   = 4'd11,
    ADDR_OUT_SIZE   = 4'd12
  } addr_index_e;

  localparam int unsigned ADDRESSES = 13;

  typedef struct packed {
    key_e key;
    logic [3:0] index;
    logic writable;
  } access_t;

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_COMMIT,
    WRITE_RESPOND
  } write_state_e;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_SELECT,
    READ_RESPOND
  } read_state_e;

  // Register map
  function automatic access_t decode(logic [AXIL_AW-1:0] addr);
    access_t access;
    access = '{key: KEY_NONE, index: '0, writable: 1'b0};
    if (addr >= REG_SRC_LUMA && addr <= REG_OUT_SIZE && addr != REG_SIDE_CTRL) begin
      access = '{key: KEY_ADDRESS, index: 4'((addr - REG_SRC_LUMA) >> 2), writable: 1'b1};
    end else begin
      case (addr)
        REG_ID: access.key = KEY_ID;
        REG_CONFIG: access.key = KEY_CONFIG;
        REG_CTRL: access = '{key: KEY_CTRL, index: '0, writable: 1'b1};
        REG_STATUS: access.key = KEY_STATUS;
        REG_INT_STATUS: access = '{key: KEY_INT_STATUS, index: '0, writable: 1'b1};
        REG_INT_ENABLE: access = '{key: KEY_INT_ENABLE, index: '0, writable: 1'b1};
        REG_PUSH: access = '{key: KEY_PUSH, index: '0, writable: 1'b1};
        REG_PUSH_STATUS: access.key = KEY_PUSH_STATUS;
        REG_ERR_STATUS: access.key = KEY_ERR_STATUS;
        REG_ERR_MB: access.key = KEY_ERR_MB;
        REG_DONE_STATUS: access.key = KEY_DONE_STATUS;
        REG_DONE_BYTES: access.key = KEY_DONE_BYTES;
        REG_DONE_SKIP: access = '{key: KEY_DONE_COUNT, index: 4'(KIND_SKIP), writable: 1'b0};
        REG_DONE_INTER: access = '{key: KEY_DONE_COUNT, index: 4'(KIND_INTER), writable: 1'b0};
        REG_DONE_I16: access = '{key: KEY_DONE_COUNT, index: 4'(KIND_I16), writable: 1'b0};
        REG_DONE_I4: access = '{key: KEY_DONE_COUNT, index: 4'(KIND_I4X4), writable: 1'b0};
        REG_DONE_PCM: access = '{key: KEY_DONE_COUNT, index: 4'(KIND_PCM), writable: 1'b0};
        REG_DONE_COST: access.key = KEY_DONE_COST;
        REG_PERF_CYCLES: access.key = KEY_PERF_CYCLES;
        REG_PERF_WAIT_FETCH: access.key = KEY_PERF_WAIT_FETCH;
        REG_PERF_WAIT_STREAM: access.key = KEY_PERF_WAIT_STREAM;
        REG_PERF_DROPPED: access.key = KEY_PERF_DROPPED;
        REG_FRAME_TYPE: access = '{key: KEY_FRAME_TYPE, index: '0, writable: 1'b1};
        REG_FRAME_QP: access = '{key: KEY_FRAME_QP, index: '0, writable: 1'b1};
        REG_FRAME_NUM: access = '{key: KEY_FRAME_NUM, index: '0, writable: 1'b1};
        REG_FRAME_IDR: access = '{key: KEY_FRAME_IDR, index: '0, writable: 1'b1};
        REG_FRAME_SLICE: access = '{key: KEY_FRAME_SLICE, index: '0, writable: 1'b1};
        REG_FRAME_MODES: access = '{key: KEY_FRAME_MODES, index: '0, writable: 1'b1};
        REG_FRAME_WIDTH: access = '{key: KEY_FRAME_WIDTH, index: '0, writable: 1'b1};
        REG_FRAME_HEIGHT: access = '{key: KEY_FRAME_HEIGHT, index: '0, writable: 1'b1};
        REG_FRAME_ID: access = '{key: KEY_FRAME_ID, index: '0, writable: 1'b1};
        REG_SIDE_CTRL: access = '{key: KEY_SIDE_CTRL, index: '0, writable: 1'b1};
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
  logic write_start;
  logic write_commit;
  logic write_legal;
  logic push_hold;
  logic [AXIL_DW-1:0] read_value;

  // Frame staging
  frame_type_e frame_type;
  logic [QP_W-1:0] frame_qp;
  logic [CHROMA_OFFSET_W-1:0] frame_chroma_offset;
  logic [15:0] frame_num;
  logic [4:0] frame_log2_max;
  logic [15:0] frame_idr_id;
  logic [7:0] frame_pps_id;
  logic [7:0] frame_slice_rows;
  logic [3:0] frame_mode_enable;
  logic [PENALTY_W-1:0] frame_penalty;
  logic [DIM_W-1:0] frame_width;
  logic [DIM_W-1:0] frame_height;
  logic [15:0] frame_id;
  logic [ADDRESSES-1:0][AXI_AW-1:0] frame_address;
  logic frame_side_enable;
  logic [1:0] frame_type_raw;

  // Push checks and queue
  logic [SETTLE_W-1:0] settle;
  logic staging_write;
  push_reason_e staged_reason;
  logic push_request;
  logic take;
  logic [QUEUE_LEVEL_W-1:0] level;
  frame_cfg_t staged_frame;
  logic [QUEUE_DEPTH-1:0][$bits(frame_cfg_t)-1:0] entries;

  // Control, status and interrupts
  logic ctrl_enable;
  logic ctrl_abort;
  logic ctrl_resume;
  logic [INT_BITS-1:0] int_status;
  logic [INT_BITS-1:0] int_enable;
  logic [3:0] push_status_reason;
  logic [15:0] push_status_id;
  logic err_valid;
  stream_e err_stream;
  logic [1:0] err_resp;
  logic err_overflow;
  logic [15:0] err_id;
  logic [MB_ADDR_W-1:0] err_mb;

  // Results of the running frame and of the last completed one
  logic running;
  logic [MB_KINDS-1:0][31:0] run_count;
  logic [COST_W-1:0] run_cost;
  logic [MB_KINDS-1:0][31:0] done_kind;
  logic [COST_W-1:0] done_cost;
  logic [AXI_AW-1:0] done_bytes;
  logic [15:0] done_id;
  logic [15:0] done_count;
  logic [31:0] perf_cycles;
  logic [31:0] perf_wait_fetch;
  logic [31:0] perf_wait_stream;
  logic [31:0] perf_dropped;

  logic unused_inputs;

  // Ignore protection, strobes and the queue's second entry
  assign unused_inputs  = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb, aw_addr[1:0], ar_addr[1:0],
      read_access.writable, entries[QUEUE_DEPTH-1:1]};

  // Accept address and data in either order, one write and one read at a time
  assign s_axil_awready = rst_n && !aw_held;
  assign s_axil_wready = rst_n && !w_held;
  assign s_axil_arready = rst_n && !ar_held;
  assign s_axil_bvalid = rst_n && (write_state == WRITE_RESPOND);
  assign s_axil_rvalid = rst_n && (read_state == READ_RESPOND);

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

  // Hold a push in its commit cycle until the checks have settled on the staged registers
  assign push_hold    = (write_access.key == KEY_PUSH) && (settle != '0);
  assign write_start  = (write_state == WRITE_IDLE) && aw_held && w_held;
  assign write_commit = (write_state == WRITE_COMMIT) && !push_hold;
  assign write_legal  = (write_access.key != KEY_NONE) && write_access.writable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state <= WRITE_IDLE;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
      write_access <= '{key: KEY_NONE, index: '0, writable: 1'b0};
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
            write_access <= decode({aw_addr[AXIL_AW-1:2], 2'b00});
            write_state  <= WRITE_COMMIT;
          end
        end
        WRITE_COMMIT: begin
          if (!push_hold) begin
            write_state  <= WRITE_RESPOND;
            s_axil_bresp <= write_legal ? RESP_OKAY : RESP_SLVERR;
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

  // Read pipeline: decode, then select into the data register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= READ_IDLE;
      ar_held <= 1'b0;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
      read_access <= '{key: KEY_NONE, index: '0, writable: 1'b0};
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end

      case (read_state)
        READ_IDLE: begin
          if (ar_held) begin
            read_access <= decode({ar_addr[AXIL_AW-1:2], 2'b00});
            read_state  <= READ_SELECT;
          end
        end
        READ_SELECT: begin
          read_state   <= READ_RESPOND;
          s_axil_rdata <= read_value;
          s_axil_rresp <= (read_access.key == KEY_NONE) ? RESP_SLVERR : RESP_OKAY;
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

  // Read mux
  always_comb begin
    read_value = '0;
    case (read_access.key)
      KEY_ID: read_value = ID_VALUE;
      KEY_CONFIG: read_value[DIM_W-1:0] = DIM_W'(MAX_WIDTH);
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
        read_value[6] = err_overflow;
        read_value[8] = err_valid;
        read_value[31:16] = err_id;
      end
      KEY_ERR_MB: read_value[MB_ADDR_W-1:0] = err_mb;
      KEY_DONE_STATUS: read_value = {done_count, done_id};
      KEY_DONE_BYTES: read_value = done_bytes;
      KEY_DONE_COUNT: begin
        for (int kind = 0; kind < MB_KINDS; kind++) begin
          if (read_access.index == 4'(kind)) begin
            read_value = done_kind[kind];
          end
        end
      end
      KEY_DONE_COST: read_value = done_cost;
      KEY_PERF_CYCLES: read_value = perf_cycles;
      KEY_PERF_WAIT_FETCH: read_value = perf_wait_fetch;
      KEY_PERF_WAIT_STREAM: read_value = perf_wait_stream;
      KEY_PERF_DROPPED: read_value = perf_dropped;
      KEY_FRAME_TYPE: read_value[1:0] = frame_type_raw;
      KEY_FRAME_QP: begin
        read_value[QP_W-1:0] = frame_qp;
        read_value[12:8] = frame_chroma_offset;
      end
      KEY_FRAME_NUM: begin
        read_value[15:0]  = frame_num;
        read_value[20:16] = frame_log2_max;
      end
      KEY_FRAME_IDR: begin
        read_value[15:0]  = frame_idr_id;
        read_value[23:16] = frame_pps_id;
      end
      KEY_FRAME_SLICE: read_value[7:0] = frame_slice_rows;
      KEY_FRAME_MODES: begin
        read_value[3:0]   = frame_mode_enable;
        read_value[31:16] = frame_penalty;
      end
      KEY_FRAME_WIDTH: read_value[DIM_W-1:0] = frame_width;
      KEY_FRAME_HEIGHT: read_value[DIM_W-1:0] = frame_height;
      KEY_FRAME_ID: read_value[15:0] = frame_id;
      KEY_ADDRESS: begin
        for (int index = 0; index < ADDRESSES; index++) begin
          if (read_access.index == 4'(index)) begin
            read_value = frame_address[index];
          end
        end
      end
      KEY_SIDE_CTRL: read_value[0] = frame_side_enable;
      default: read_value = '0;
    endcase
  end

  // Frame registers
  assign frame_type = frame_type_e'(frame_type_raw);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_type_raw <= '0;
      frame_qp <= '0;
      frame_chroma_offset <= '0;
      frame_num <= '0;
      frame_log2_max <= '0;
      frame_idr_id <= '0;
      frame_pps_id <= '0;
      frame_slice_rows <= '0;
      frame_mode_enable <= MODE_ENABLE_RESET;
      frame_penalty <= '0;
      frame_width <= '0;
      frame_height <= '0;
      frame_id <= '0;
      frame_address <= '0;
      frame_side_enable <= 1'b0;
    end else if (write_commit) begin
      case (write_access.key)
        KEY_FRAME_TYPE: frame_type_raw <= w_data[1:0];
        KEY_FRAME_QP: begin
          frame_qp <= w_data[QP_W-1:0];
          frame_chroma_offset <= w_data[12:8];
        end
        KEY_FRAME_NUM: begin
          frame_num <= w_data[15:0];
          frame_log2_max <= w_data[20:16];
        end
        KEY_FRAME_IDR: begin
          frame_idr_id <= w_data[15:0];
          frame_pps_id <= w_data[23:16];
        end
        KEY_FRAME_SLICE: frame_slice_rows <= w_data[7:0];
        KEY_FRAME_MODES: begin
          frame_mode_enable <= w_data[3:0];
          frame_penalty <= w_data[31:16];
        end
        KEY_FRAME_WIDTH: frame_width <= w_data[DIM_W-1:0];
        KEY_FRAME_HEIGHT: frame_height <= w_data[DIM_W-1:0];
        KEY_FRAME_ID: frame_id <= w_data[15:0];
        KEY_ADDRESS: frame_address[write_access.index] <= w_data;
        KEY_SIDE_CTRL: frame_side_enable <= w_data[0];
        default: ;
      endcase
    end
  end

  // Count the check pipeline down after every write of a frame register
  assign staging_write = write_commit && write_access.writable &&
      (write_access.key >= KEY_FRAME_TYPE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= '0;
    end else if (staging_write) begin
      settle <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle != '0) begin
      settle <= settle - SETTLE_W'(1);
    end
  end

  // Check the staged frame
  sqb_enc_push_check u_push_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .staged       (staged_frame),
      .staged_reason(staged_reason)
  );

  // Push the staged frame, take the head
  assign push_request = write_commit && (write_access.key == KEY_PUSH) && w_data[0];
  assign take = queue.valid && queue.pop;

  // Build the queue entry from the staged registers
  always_comb begin
    staged_frame.frame_type = frame_type;
    staged_frame.qp = frame_qp;
    staged_frame.chroma_qp_offset = frame_chroma_offset;
    staged_frame.frame_num = frame_num;
    staged_frame.log2_max_frame_num = frame_log2_max;
    staged_frame.idr_pic_id = frame_idr_id;
    staged_frame.pps_id = frame_pps_id;
    staged_frame.slice_rows = frame_slice_rows;
    staged_frame.mode_enable = frame_mode_enable;
    staged_frame.intra_penalty = frame_penalty;
    staged_frame.width = frame_width;
    staged_frame.height = frame_height;
    staged_frame.frame_id = frame_id;
    staged_frame.src_luma = frame_address[ADDR_SRC_LUMA];
    staged_frame.src_chroma = frame_address[ADDR_SRC_CHROMA];
    staged_frame.src_stride = frame_address[ADDR_SRC_STRIDE];
    staged_frame.ref_luma = frame_address[ADDR_REF_LUMA];
    staged_frame.ref_chroma = frame_address[ADDR_REF_CHROMA];
    staged_frame.ref_stride = frame_address[ADDR_REF_STRIDE];
    staged_frame.rec_luma = frame_address[ADDR_REC_LUMA];
    staged_frame.rec_chroma = frame_address[ADDR_REC_CHROMA];
    staged_frame.rec_stride = frame_address[ADDR_REC_STRIDE];
    staged_frame.side_base = frame_address[ADDR_SIDE_BASE];
    staged_frame.side_enable = frame_side_enable;
    staged_frame.out_base = frame_address[ADDR_OUT_BASE];
    staged_frame.out_size = frame_address[ADDR_OUT_SIZE];
  end

  // Queue, control pulses, interrupts and frame results
  sqb_frame_queue #(
      .ENTRY_W ($bits(frame_cfg_t)),
      .DEPTH   (QUEUE_DEPTH),
      .REASON_W(4),
      .ERROR_W (6 + MB_ADDR_W)
  ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .push_request      (push_request),
      .staged_reason     (staged_reason),
      .staged_id         (frame_id),
      .staged_entry      (staged_frame),
      .push_status_reason(push_status_reason),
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
      .frame_done        (ctl.frame_done),
      .frame_error       (ctl.frame_error),
      .abort_done        (ctl.abort_done),
      .error_info        ({ctl.error_stream, ctl.error_resp, ctl.error_overflow, ctl.error_mb}),
      .error_id          (ctl.frame_id),
      .done_frame_id     (ctl.frame_id),
      .err_valid         (err_valid),
      .err_info          ({err_stream, err_resp, err_overflow, err_mb}),
      .err_id            (err_id),
      .done_id           (done_id),
      .done_count        (done_count)
  );

  assign queue.valid = (level != '0);
  assign queue.cfg   = frame_cfg_t'(entries[0]);
  assign ctl.enable  = ctrl_enable;
  assign ctl.abort   = ctrl_abort;
  assign ctl.resume  = ctrl_resume;

  // Accumulate the running frame's results and counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      run_count <= '0;
      run_cost <= '0;
      perf_cycles <= '0;
      perf_wait_fetch <= '0;
      perf_wait_stream <= '0;
      perf_dropped <= '0;
    end else if (ctl.frame_start) begin
      running <= 1'b1;
      run_count <= '0;
      run_cost <= '0;
      perf_cycles <= 32'd1;
      perf_wait_fetch <= '0;
      perf_wait_stream <= '0;
      perf_dropped <= '0;
    end else begin
      if (ctl.frame_done || ctl.frame_error || ctl.abort_done) begin
        running <= 1'b0;
      end
      if (running) begin
        perf_cycles <= perf_cycles + 32'd1;
      end
      for (int kind = 0; kind < MB_KINDS; kind++) begin
        if (stat.mb_valid && (stat.mb_kind == mb_kind_e'(kind))) begin
          run_count[kind] <= run_count[kind] + 32'd1;
        end
      end
      if (stat.mb_valid) begin
        run_cost <= run_cost + stat.mb_cost;
      end
      if (ctl.wait_fetch) begin
        perf_wait_fetch <= perf_wait_fetch + 32'd1;
      end
      if (stat.wait_stream) begin
        perf_wait_stream <= perf_wait_stream + 32'd1;
      end
      if (stat.dropped) begin
        perf_dropped <= perf_dropped + 32'd1;
      end
    end
  end

  // Publish the done record in the cycle the frame completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_kind  <= '0;
      done_cost  <= '0;
      done_bytes <= '0;
    end else if (ctl.frame_done) begin
      done_kind  <= run_count;
      done_cost  <= run_cost;
      done_bytes <= stat.stream_bytes;
    end else if (ctl.frame_error && ctl.error_overflow) begin
      done_bytes <= stat.stream_bytes;
    end
  end
endmodule
