// Weight buffer

module sqb_wbuf
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_layer_if.wbuf layer,
    sqb_issue_if.sink issue,
    sqb_wload_if.unit wload,
    sqb_dma_rd_if.client wt_rd,
    sqb_wrow_if.wbuf wrow
);
  localparam int unsigned HALVES = 2;
  localparam int unsigned BEATS_PER_WORD = VEC_BITS / AXI_DW;
  localparam int unsigned BEATS_PER_ROW = LANES * BEATS_PER_WORD;
  localparam int unsigned ROW_SHIFT = $clog2(BEATS_PER_ROW);
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned PART_W = (BEATS_PER_WORD > 1) ? $clog2(BEATS_PER_WORD) : 1;
  localparam int unsigned READ_DELAY = GATHER_LAT - 2;

  typedef struct packed {
    logic valid;
    logic slot;
    logic [WROW_W-1:0] row;
    logic group_last;
  } read_t;

  logic running;

  logic load_take;
  logic loading;
  logic load_slot;
  logic [AXI_AW-1:0] load_addr;
  logic [REQ_BEATS_W-1:0] load_beats;
  logic [WROW_W-1:0] load_last_row;
  logic request_pending;
  logic loaded_pulse;

  logic beat;
  logic [PART_W-1:0] part;
  logic [LANE_W-1:0] lane;
  logic [WROW_W-1:0] row;
  logic word_done;
  logic load_end;
  logic [VEC_BITS-1:0] assembled;

  logic write_valid;
  logic write_last;
  logic [LANE_W-1:0] write_lane;
  logic [WROW_W-1:0] write_row;
  logic [VEC_BITS-1:0] write_data;

  read_t issue_read;
  read_t [READ_DELAY-1:0] read_pipe;
  read_t read_now;
  logic out_valid;
  logic out_slot;
  logic out_group_last;
  logic [HALVES-1:0] read_enable;
  logic [HALVES-1:0][LANES-1:0][VEC_BITS-1:0] ram_rdata;
  logic [1:0] released;
  logic reads_in_flight;

  // Leave reset before accepting work
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Take one load at a time
  assign wload.ready = running && !loading && !layer.flush;
  assign load_take   = wload.valid && wload.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
      request_pending <= 1'b0;
    end else if (layer.flush) begin
      loading <= 1'b0;
      request_pending <= 1'b0;
    end else if (load_take) begin
      loading <= 1'b1;
      request_pending <= 1'b1;
    end else begin
      if (write_valid && write_last) begin
        loading <= 1'b0;
      end
      if (wt_rd.req_ready) begin
        request_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      load_slot <= wload.slot;
      load_addr <= wload.addr;
      load_beats <= REQ_BEATS_W'(wload.rows) << ROW_SHIFT;
      load_last_row <= WROW_W'(wload.rows - 1'b1);
    end
  end

  // Ask for the whole group in one request
  assign wt_rd.req_valid = request_pending;
  assign wt_rd.req_addr = load_addr;
  assign wt_rd.req_beats = load_beats;

  // Walk the DRAM order: part of a lane word, then lane, then row
  assign beat = wt_rd.rsp_valid && loading && !layer.flush;
  assign word_done = (part == PART_W'(BEATS_PER_WORD - 1));
  assign load_end = word_done && (lane == LANE_W'(LANES - 1)) && (row == load_last_row);

  always_ff @(posedge clk) begin
    if (!rst_n || load_take) begin
      part <= '0;
      lane <= '0;
      row  <= '0;
    end else if (beat) begin
      part <= word_done ? '0 : part + 1'b1;
      if (word_done) begin
        lane <= (lane == LANE_W'(LANES - 1)) ? '0 : lane + 1'b1;
        if (lane == LANE_W'(LANES - 1)) begin
          row <= row + 1'b1;
        end
      end
    end
  end

  // Collect the lower beats of a lane word, since the macros take whole words
  if (BEATS_PER_WORD > 1) begin : g_assemble
    logic [BEATS_PER_WORD-2:0][AXI_DW-1:0] lower;

    always_ff @(posedge clk) begin
      if (beat && !word_done) begin
        lower[part] <= wt_rd.rsp_data;
      end
    end
    assign assembled = {wt_rd.rsp_data, lower};
  end else begin : g_direct
    assign assembled = wt_rd.rsp_data;
  end

  // Register the lane write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_last  <= 1'b0;
    end else begin
      write_valid <= beat && word_done;
      write_last  <= beat && load_end;
    end
  end

  always_ff @(posedge clk) begin
    if (beat && word_done) begin
      write_lane <= lane;
      write_row  <= row;
      write_data <= assembled;
    end
  end

  // Report the group loaded once its last word is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_pulse <= 1'b0;
    end else begin
      loaded_pulse <= write_valid && write_last && !layer.flush;
    end
  end

  assign wload.loaded = loaded_pulse ? (2'b01 << load_slot) : 2'b00;

  // Delay the issue to the read cycle
  assign issue_read.valid = issue.valid;
  assign issue_read.slot = issue.cmd.slot;
  assign issue_read.row = (layer.cfg.mode == MODE_PLANE) ? '0 : WROW_W'(issue.cmd.chunk);
  assign issue_read.group_last = issue.cmd.group_last;

  // Drop reads in flight on flush, as the gather drops their vectors
  always_ff @(posedge clk) begin
    if (!rst_n || layer.flush) begin
      read_pipe <= '0;
      out_valid <= 1'b0;
    end else begin
      read_pipe[0] <= issue_read;
      for (int stage = 1; stage < READ_DELAY; stage++) begin
        read_pipe[stage] <= read_pipe[stage-1];
      end
      out_valid <= read_now.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_now.valid) begin
      out_slot <= read_now.slot;
      out_group_last <= read_now.group_last;
    end
  end

  assign read_now = read_pipe[READ_DELAY-1];
  assign read_enable[0] = read_now.valid && !read_now.slot;
  assign read_enable[1] = read_now.valid && read_now.slot;

  // One single-port RAM per lane and half
  for (genvar half = 0; half < HALVES; half++) begin : g_half
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic write_enable;

      assign write_enable = write_valid && (load_slot == half[0]) && (write_lane == LANE_W'(l));

      sqb_ram_1p #(
          .DEPTH(WBUF_ROWS),
          .WIDTH(VEC_BITS)
      ) u_ram (
          .clk   (clk),
          .enable(read_enable[half] || write_enable),
          .write (write_enable),
          .addr  (write_enable ? write_row : read_now.row),
          .wdata (write_data),
          .rdata (ram_rdata[half][l])
      );
    end
  end

  // Register the row of the half that was read
  always_ff @(posedge clk) begin
    if (!rst_n || layer.flush) begin
      wrow.valid <= 1'b0;
      released   <= 2'b00;
    end else begin
      wrow.valid <= out_valid;
      released   <= (out_valid && out_group_last) ? (2'b01 << out_slot) : 2'b00;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      wrow.data <= ram_rdata[out_slot];
    end
  end

  assign wload.released = released;

  // Idle with no load and no read in flight
  always_comb begin
    reads_in_flight = out_valid;
    for (int stage = 0; stage < READ_DELAY; stage++) begin
      reads_in_flight = reads_in_flight || read_pipe[stage].valid;
    end
  end

  assign layer.wbuf_idle = !loading && !write_valid && !loaded_pulse && !reads_in_flight;
endmodule
