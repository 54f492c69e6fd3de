// Host register file

module sqb_host_regs
  import sqb_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic block,
    output logic axil_idle,

    // Register port
    input logic [AXIL_AW-1:2] s_axil_awaddr,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AXIL_AW-1:2] s_axil_araddr,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [AXIL_DW-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic irq,

    // Control
    output logic enable,
    output logic abort,
    output logic evq_restart,
    output logic soft_reset_req,
    output logic [31:0] wt_base,
    output logic signed [15:0] cand_thresh,
    output logic [31:0] job_base,
    output logic [8:0] job_size,
    output logic [7:0] job_prod,
    output logic [31:0] evq_base,
    output logic [12:0] evq_size,
    output logic [15:0] retry_cycles,
    output logic [15:0] frame_thresh,
    output logic frame_thresh_write,
    output logic [31:0] coal_timeout,

    // Status
    input logic busy,
    input logic job_start,
    input logic halted,
    input logic frame_open,
    input logic soft_reset_pending,
    input logic evq_stopped,
    input logic evq_overflow,
    input logic evq_drained,
    input logic [7:0] job_cons,
    input logic [7:0] job_fetch,
    input logic [11:0] evq_prod,
    input logic [15:0] frame_count,

    // Interrupt and error sources
    input logic int_frame,
    input logic int_error,
    input logic int_overflow,
    input logic int_fault,
    input logic fault_valid,
    input logic [7:0] fault_index,
    input logic [2:0] fault_client,
    input logic [1:0] fault_resp,

    // Performance counters
    input logic [31:0] perf_total,
    input logic [31:0] perf_issue,
    input logic [STALL_CAUSES-1:0][31:0] perf_stall,
    input logic [31:0] perf_max_gap,
    input logic [31:0] perf_layers,
    output logic layer_read_start,
    output logic [5:0] layer_read_index,
    input logic layer_read_done,
    input logic [31:0] layer_read_data,

    // Table windows
    output logic table_start,
    output logic table_write,
    output logic table_select_thr,
    output logic [THR_AW-1:0] table_entry,
    output logic [1:0] table_word,
    output logic [WORD_BITS-1:0] table_wdata,
    input logic table_done,
    input logic [WORD_BITS-1:0] table_rdata,

    // Scratchpad debug window
    output logic dbg_req,
    output logic dbg_write,
    output logic [15:0] dbg_addr,
    output logic [WORD_BITS-1:0] dbg_wdata,
    input logic dbg_rvalid,
    input logic [WORD_BITS-1:0] dbg_rdata
);
  localparam int unsigned DBG_TIMEOUT = 8;
  localparam int unsigned DBG_LINE_W = 12;
  localparam int unsigned ERROR_SET_BIT = 31;
  localparam int unsigned SIZE_MIN = 2;
  localparam logic [15:0] RETRY_RESET = 16'd64;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_DECODE,
    ENG_TABLE,
    ENG_LAYER,
    ENG_DEBUG
  } engine_state_e;

  engine_state_e state;
  logic aw_held;
  logic w_held;
  logic ar_held;
  logic [AXIL_AW-1:2] aw_addr;
  logic [AXIL_DW-1:0] w_data;
  logic [AXIL_AW-1:2] ar_addr;
  logic prefer_read;
  logic want_write;
  logic want_read;
  logic choose_write;
  logic choose_read;
  logic pick_write;
  logic pick_read;
  logic access_write;
  logic [AXIL_AW-1:2] addr;
  logic [15:0] word_addr;
  logic is_opc;
  logic is_thr;
  logic is_layer;
  logic is_dbg_data;
  logic dbg_ok;
  logic [3:0] dbg_timer;
  logic [15:0] dbg_pointer;
  logic [AXIL_DW-1:0] reg_rdata;
  logic reg_mapped;
  logic reg_write;
  logic reg_refused;
  logic busy_q;
  logic ring_quiet_q;
  logic evq_quiet_q;
  logic evq_stopped_q;
  logic [7:0] ring_cons_q;
  logic [7:0] ring_prod_q;
  logic ring_ahead_q;
  logic new_past_cons;
  logic new_past_prod;
  logic job_prod_ok;
  logic [8:0] new_job_size;
  logic [12:0] new_evq_size;
  logic job_size_ok;
  logic evq_size_ok;
  logic queues_sized;
  logic [INT_BITS-1:0] int_status;
  logic [INT_BITS-1:0] int_enable;
  logic [INT_BITS-1:0] int_set;
  logic [INT_BITS-1:0] int_clear;
  logic [31:0] last_error;

  // Accept address and data channels in either order
  // While the soft reset drains the port, take only the missing half of a write that already
  // holds its other half, so that the write completes before the pulse and nothing new starts.
  assign s_axil_awready = rst_n && !aw_held && (!block || w_held);
  assign s_axil_wready  = rst_n && !w_held && (!block || aw_held);
  assign s_axil_arready = rst_n && !block && !ar_held;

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

  // Pick the next access, alternating when both wait
  assign want_write = aw_held && w_held && !s_axil_bvalid;
  assign want_read = ar_held && !s_axil_rvalid;
  assign choose_write = (state == ENG_IDLE) && want_write && (!want_read || !prefer_read);
  assign choose_read = (state == ENG_IDLE) && want_read && !choose_write;

  // Decode from flops in the cycle after the choice, to keep the register enables short
  assign pick_write = (state == ENG_DECODE) && access_write;
  assign pick_read = (state == ENG_DECODE) && !access_write;
  assign word_addr = {addr, 2'b00};

  // Hold the address of the chosen access
  // It is only read from the decode cycle on, so it needs no reset.
  always_ff @(posedge clk) begin
    if (choose_write || choose_read) begin
      addr <= choose_write ? aw_addr : ar_addr;
    end
  end

  // Decode windows
  assign is_opc = (addr[15:10] == WIN_OPC_BASE[15:10]);
  assign is_thr = (addr[15:13] == WIN_THR_BASE[15:13]);
  assign is_layer = (addr[15:8] == REG_PERF_LAYER_BASE[15:8]);
  assign is_dbg_data = (word_addr == REG_DBG_DATA);
  assign dbg_ok = !busy && ({1'b0, dbg_pointer[14:3]} < (DBG_LINE_W + 1)'(SPAD_DEPTH));

  assign table_start = (pick_write || pick_read) && (is_opc || is_thr);
  assign table_write = pick_write;
  assign table_select_thr = is_thr;
  assign table_entry = is_thr ? addr[12:2] : THR_AW'(addr[9:4]);
  assign table_word = addr[3:2];
  assign table_wdata = w_data;

  assign layer_read_start = pick_read && is_layer;
  assign layer_read_index = addr[7:2];

  // Read mux for plain registers
  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    case (word_addr)
      REG_ID: reg_rdata = BLOCK_ID;
      REG_CTRL: reg_rdata[CTRL_ENABLE] = enable;
      REG_STATUS: begin
        reg_rdata[STAT_BUSY] = busy;
        reg_rdata[STAT_HALTED] = halted;
        reg_rdata[STAT_EVQ_STOPPED] = evq_stopped;
        reg_rdata[STAT_EVQ_OVERFLOW] = evq_overflow;
        reg_rdata[STAT_FRAME_OPEN] = frame_open;
        reg_rdata[STAT_SOFT_RESET] = soft_reset_pending;
      end
      REG_INT_STATUS: reg_rdata = 32'(int_status);
      REG_INT_ENABLE: reg_rdata = 32'(int_enable);
      REG_JOB_BASE: reg_rdata = job_base;
      REG_JOB_SIZE: reg_rdata = 32'(job_size);
      REG_JOB_PROD: reg_rdata = 32'(job_prod);
      REG_JOB_CONS: reg_rdata = 32'(job_cons);
      REG_JOB_FETCH: reg_rdata = 32'(job_fetch);
      REG_EVQ_BASE: reg_rdata = evq_base;
      REG_EVQ_SIZE: reg_rdata = 32'(evq_size);
      REG_EVQ_PROD: reg_rdata = 32'(evq_prod);
      REG_FRAME_THRESH: reg_rdata = 32'(frame_thresh);
      REG_FRAME_COUNT: reg_rdata = 32'(frame_count);
      REG_COAL_TIMEOUT: reg_rdata = coal_timeout;
      REG_RETRY: reg_rdata = 32'(retry_cycles);
      REG_WT_BASE: reg_rdata = wt_base;
      REG_CAND_THRESH: reg_rdata = 32'(unsigned'(cand_thresh));
      REG_LAST_ERROR: reg_rdata = last_error;
      REG_DBG_ADDR: reg_rdata = 32'(dbg_pointer);
      REG_BUILD: reg_rdata = {16'(SPAD_DEPTH), 8'(VEC_WORDS), 8'(LANES)};
      REG_PERF_TOTAL: reg_rdata = perf_total;
      REG_PERF_ISSUE: reg_rdata = perf_issue;
      REG_PERF_STALL_WEIGHT: reg_rdata = perf_stall[STALL_WEIGHT];
      REG_PERF_STALL_INPUT: reg_rdata = perf_stall[STALL_INPUT];
      REG_PERF_STALL_CREDIT: reg_rdata = perf_stall[STALL_CREDIT];
      REG_PERF_STALL_BANK: reg_rdata = perf_stall[STALL_BANK];
      REG_PERF_MAX_GAP: reg_rdata = perf_max_gap;
      REG_PERF_LAYERS: reg_rdata = perf_layers;
      default: reg_mapped = 1'b0;
    endcase
  end

  // Sample the state that the write guards compare against
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      ring_quiet_q <= 1'b0;
      evq_quiet_q <= 1'b0;
      evq_stopped_q <= 1'b0;
      ring_cons_q <= '0;
      ring_prod_q <= '0;
      ring_ahead_q <= 1'b0;
    end else begin
      busy_q <= busy || job_start;
      ring_quiet_q <= !enable && !busy && (job_fetch == job_prod) && (job_cons == job_prod);
      evq_quiet_q <= !enable && !busy && evq_drained;
      evq_stopped_q <= evq_stopped;
      ring_cons_q <= job_cons;
      ring_prod_q <= job_prod;
      ring_ahead_q <= (job_prod >= job_cons);
    end
  end

  // Refuse writes that would leave the ring, the queue or a running job inconsistent
  assign new_job_size = w_data[8:0];
  assign new_evq_size = w_data[12:0];
  assign job_size_ok = (new_job_size >= 9'(SIZE_MIN)) && (new_job_size <= 9'(JOB_RING_MAX)) &&
      (new_job_size > {1'b0, job_prod});
  assign evq_size_ok = (new_evq_size >= 13'(SIZE_MIN)) && (new_evq_size <= 13'(EVQ_MAX)) &&
      (evq_stopped_q || (new_evq_size > {1'b0, evq_prod}));

  // A producer write may move the index on by at most the free slots. Going round the ring from
  // the consumer index, the new index must then lie at or past the old one. The indices of the
  // cycle before are used, which can only hold back a write, never let one overfill the ring.
  // Both indices are compared against the new one at once, with no subtract, because the refusal
  // gates every register write and an offset add here missed the clock.
  assign new_past_cons = (w_data[7:0] >= ring_cons_q);
  assign new_past_prod = (w_data[7:0] >= ring_prod_q);
  assign job_prod_ok = ({1'b0, w_data[7:0]} < job_size) &&
      ((new_past_cons == ring_ahead_q) ? new_past_prod : ring_ahead_q);

  // Refuse ENABLE until both queues have a size, because a zero size would put the ring and the
  // event slots outside their queues
  assign queues_sized = (job_size >= 9'(SIZE_MIN)) && (evq_size >= 13'(SIZE_MIN));

  always_comb begin
    reg_refused = 1'b0;
    case (word_addr)
      REG_CTRL: reg_refused = w_data[CTRL_ENABLE] && !w_data[CTRL_SOFT_RESET] && !queues_sized;
      REG_JOB_BASE: reg_refused = !ring_quiet_q;
      REG_JOB_SIZE: reg_refused = !ring_quiet_q || !job_size_ok;
      REG_JOB_PROD: reg_refused = !job_prod_ok;
      REG_EVQ_BASE: reg_refused = !evq_stopped_q && !evq_quiet_q;
      REG_EVQ_SIZE: reg_refused = (!evq_stopped_q && !evq_quiet_q) || !evq_size_ok;
      REG_RETRY: reg_refused = (w_data[15:0] == '0);
      REG_WT_BASE, REG_CAND_THRESH: reg_refused = busy_q;
      default: ;
    endcase
  end

  assign reg_write = pick_write && !is_opc && !is_thr && !is_layer && !is_dbg_data && reg_mapped &&
      !reg_refused;

  // Run one access at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ENG_IDLE;
      aw_held <= 1'b0;
      w_held <= 1'b0;
      ar_held <= 1'b0;
      prefer_read <= 1'b0;
      access_write <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_bresp <= RESP_OKAY;
      s_axil_rresp <= RESP_OKAY;
      s_axil_rdata <= '0;
      dbg_req <= 1'b0;
      dbg_timer <= '0;
    end else begin
      dbg_req <= 1'b0;

      if (s_axil_awvalid && s_axil_awready) begin
        aw_held <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held <= 1'b1;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end

      case (state)
        ENG_IDLE: begin
          if (choose_write || choose_read) begin
            access_write <= choose_write;
            state <= ENG_DECODE;
          end
        end
        ENG_DECODE: begin
          state <= ENG_IDLE;
          prefer_read <= pick_write;
          if (pick_write) begin
            if (is_opc || is_thr) begin
              state <= ENG_TABLE;
            end else begin
              aw_held <= 1'b0;
              w_held <= 1'b0;
              s_axil_bvalid <= 1'b1;
              s_axil_bresp <= RESP_OKAY;
              if (is_dbg_data) begin
                if (dbg_ok) begin
                  dbg_req <= 1'b1;
                end else begin
                  s_axil_bresp <= RESP_SLVERR;
                end
              end else if ((!is_layer && !reg_mapped) || reg_refused) begin
                s_axil_bresp <= RESP_SLVERR;
              end
            end
          end else begin
            if (is_opc || is_thr) begin
              state <= ENG_TABLE;
            end else if (is_layer) begin
              state <= ENG_LAYER;
            end else if (is_dbg_data && dbg_ok) begin
              state <= ENG_DEBUG;
              dbg_req <= 1'b1;
              dbg_timer <= '0;
            end else begin
              ar_held <= 1'b0;
              s_axil_rvalid <= 1'b1;
              s_axil_rdata <= reg_rdata;
              s_axil_rresp <= (reg_mapped && !is_dbg_data) ? RESP_OKAY : RESP_SLVERR;
            end
          end
        end
        ENG_TABLE: begin
          if (table_done) begin
            state <= ENG_IDLE;
            if (access_write) begin
              aw_held <= 1'b0;
              w_held <= 1'b0;
              s_axil_bvalid <= 1'b1;
              s_axil_bresp <= RESP_OKAY;
            end else begin
              ar_held <= 1'b0;
              s_axil_rvalid <= 1'b1;
              s_axil_rdata <= table_rdata;
              s_axil_rresp <= RESP_OKAY;
            end
          end
        end
        ENG_LAYER: begin
          if (layer_read_done) begin
            state <= ENG_IDLE;
            ar_held <= 1'b0;
            s_axil_rvalid <= 1'b1;
            s_axil_rdata <= layer_read_data;
            s_axil_rresp <= RESP_OKAY;
          end
        end
        ENG_DEBUG: begin
          dbg_timer <= dbg_timer + 4'd1;
          if (dbg_rvalid || dbg_timer == 4'(DBG_TIMEOUT - 1)) begin
            state <= ENG_IDLE;
            ar_held <= 1'b0;
            s_axil_rvalid <= 1'b1;
            s_axil_rdata <= dbg_rdata;
            s_axil_rresp <= dbg_rvalid ? RESP_OKAY : RESP_SLVERR;
          end
        end
        // The state is reset and only ever takes a listed value, so this arm is never taken.
        // It still assigns the registers that several arms share, so that synthesis leaves
        // none of them undefined.
        default: begin
          /* verilator coverage_block_off */
          state <= ENG_IDLE;
          access_write <= 1'b0;
          prefer_read <= 1'b0;
          s_axil_bresp <= RESP_OKAY;
          s_axil_rresp <= RESP_OKAY;
          s_axil_rdata <= '0;
          dbg_timer <= '0;
        end
      endcase
    end
  end

  assign axil_idle = !aw_held && !w_held && !ar_held && !s_axil_bvalid && !s_axil_rvalid &&
      (state == ENG_IDLE);

  // Debug address, incremented after each access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pointer <= '0;
    end else if (reg_write && word_addr == REG_DBG_ADDR) begin
      dbg_pointer <= w_data[15:0];
    end else if ((pick_write && is_dbg_data && dbg_ok) || (state == ENG_DEBUG && dbg_rvalid)) begin
      dbg_pointer <= dbg_pointer + 16'd1;
    end
  end

  always_ff @(posedge clk) begin
    if ((pick_write || pick_read) && is_dbg_data) begin
      dbg_write <= pick_write;
      dbg_addr  <= dbg_pointer;
      dbg_wdata <= w_data;
    end
  end

  // Control and configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      abort <= 1'b0;
      evq_restart <= 1'b0;
      soft_reset_req <= 1'b0;
      frame_thresh_write <= 1'b0;
      int_enable <= '0;
      job_base <= '0;
      job_size <= '0;
      job_prod <= '0;
      evq_base <= '0;
      evq_size <= '0;
      frame_thresh <= '0;
      coal_timeout <= '0;
      retry_cycles <= RETRY_RESET;
      wt_base <= '0;
      cand_thresh <= '0;
    end else begin
      abort <= 1'b0;
      evq_restart <= 1'b0;
      soft_reset_req <= 1'b0;
      frame_thresh_write <= 1'b0;
      if (reg_write) begin
        case (word_addr)
          REG_CTRL: begin
            // Soft reset takes precedence over the other bits of the write
            if (w_data[CTRL_SOFT_RESET]) begin
              soft_reset_req <= 1'b1;
            end else begin
              enable <= w_data[CTRL_ENABLE];
              abort <= w_data[CTRL_ABORT];
              evq_restart <= w_data[CTRL_EVQ_RESTART];
            end
          end
          REG_INT_ENABLE: int_enable <= w_data[INT_BITS-1:0];
          REG_JOB_BASE: job_base <= {w_data[31:5], 5'd0};
          REG_JOB_SIZE: job_size <= w_data[8:0];
          REG_JOB_PROD: job_prod <= w_data[7:0];
          REG_EVQ_BASE: evq_base <= {w_data[31:4], 4'd0};
          REG_EVQ_SIZE: evq_size <= w_data[12:0];
          REG_FRAME_THRESH: begin
            frame_thresh <= w_data[15:0];
            frame_thresh_write <= 1'b1;
          end
          REG_COAL_TIMEOUT: coal_timeout <= w_data;
          REG_RETRY: retry_cycles <= w_data[15:0];
          REG_WT_BASE: wt_base <= w_data;
          REG_CAND_THRESH: cand_thresh <= signed'(w_data[15:0]);
          default: ;
        endcase
      end
    end
  end

  // Interrupt status, set wins over clear
  assign int_set[INT_FRAME] = int_frame;
  assign int_set[INT_ERROR] = int_error;
  assign int_set[INT_EVQ_OVERFLOW] = int_overflow;
  assign int_set[INT_EVQ_FAULT] = int_fault;
  assign int_clear = (reg_write && word_addr == REG_INT_STATUS) ? w_data[INT_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status <= '0;
    end else begin
      int_status <= (int_status & ~int_clear) | int_set;
    end
  end

  assign irq = |(int_status & int_enable);

  // Last error, cleared by any write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_error <= '0;
    end else if (fault_valid) begin
      last_error <= '0;
      last_error[ERROR_SET_BIT] <= 1'b1;
      last_error[7:0] <= fault_index;
      last_error[10:8] <= fault_client;
      last_error[13:12] <= fault_resp;
    end else if (reg_write && word_addr == REG_LAST_ERROR) begin
      last_error <= '0;
    end
  end
endmodule
