// Activation scratchpad and window gather

module sqb_spad
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_layer_if.spad layer,
    sqb_issue_if.sink issue,
    sqb_vec_if.gather vec,
    sqb_dst_if.spad dst,
    sqb_dbg_if.spad dbg,
    sqb_dma_rd_if.client luma_rd
);
  localparam int unsigned ENTRIES = MAX_CHUNKS * VEC_WORDS;
  localparam int unsigned WIN_BUFFERS = 3;
  localparam int unsigned BUF_W = $clog2(WIN_BUFFERS);
  localparam int unsigned KERNEL_MAX = 5;
  localparam int unsigned WIN_COLS = 2 * (SEGS - 1) + KERNEL_MAX;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned QUAD_WORDS = 4;
  localparam int unsigned BANKS = 2;
  localparam int unsigned FILL_BEATS = 64;

  layer_t cfg;
  job_ctx_t job;
  logic flush;
  logic start;
  logic plane_mode;

  // Tap table
  logic taps_built;
  logic [ENTRIES-1:0][2:0] tap_dy;
  logic [ENTRIES-1:0][2:0] tap_dx;
  logic [ENTRIES-1:0][LIN_W-1:0] tap_off;

  // Binary gather
  logic [SUB_BANKS-1:0] bin_read_enable;
  logic [SUB_BANKS-1:0][LINE_W-1:0] bin_read_line;
  logic bin_busy;
  logic bin_valid;
  issue_t bin_cmd;
  logic [VEC_BITS-1:0] bin_data;
  logic [VEC_WORDS-1:0] bin_live;
  logic [VW_W-1:0] bin_live_count;

  // Plane fetch and slicer
  logic ring_built;
  logic [SUB_BANKS-1:0] plane_read_enable;
  logic [SUB_BANKS-1:0][LINE_W-1:0] plane_read_line;
  logic row_valid;
  logic [BUF_W-1:0] row_buffer;
  logic [2:0] row_dy;
  logic [WIN_COLS-1:0][7:0] row_bytes;
  logic tile_done;
  logic release_buffer;
  logic [SEQ_W:0] release_limit;
  logic release_all;
  logic fetch_busy;
  logic plane_busy;
  logic plane_valid;
  issue_t plane_cmd;
  logic [SEGS-1:0][WORD_BITS-1:0] plane_segments;
  logic [SEGS-1:0][SEG_CNT_W-1:0] plane_ones;

  // Luma fill
  logic [SEQ_W-1:0] rows_done;
  logic fill_valid;
  logic fill_half;
  logic [LINE_W-1:0] fill_line;
  logic [QUAD_WORDS-1:0][WORD_BITS-1:0] fill_data;
  logic fill_grant;
  logic fill_busy;

  // Destination port
  logic dst_bank;
  logic [SUB_BANKS-1:0] dst_enable;
  logic [SUB_BANKS-1:0] dst_write;
  logic [SUB_BANKS-1:0][LINE_W-1:0] dst_line;
  logic [SUB_BANKS-1:0][WORD_BITS-1:0] dst_wdata;
  logic [BANKS-1:0][SUB_BANKS-1:0] dst_busy;

  // Debug port
  logic dbg_valid;
  logic dbg_bank;
  logic [2:0] dbg_sub_bank;
  logic dbg_write;
  logic [LINE_W-1:0] dbg_line;
  logic [WORD_BITS-1:0] dbg_wdata;
  logic dbg_grant;

  // Sub-bank ports
  logic [SUB_BANKS-1:0] gather_enable;
  logic [SUB_BANKS-1:0][LINE_W-1:0] gather_line;
  logic [SUB_BANKS-1:0] fill_mask;
  logic [BANKS-1:0][SUB_BANKS-1:0] bank_used;
  logic [BANKS-1:0][SUB_BANKS-1:0] ram_enable;
  logic [BANKS-1:0][SUB_BANKS-1:0] ram_write;
  logic [BANKS-1:0][SUB_BANKS-1:0][LINE_W-1:0] ram_line;
  logic [BANKS-1:0][SUB_BANKS-1:0][WORD_BITS-1:0] ram_wdata;
  logic [BANKS-1:0][SUB_BANKS-1:0][WORD_BITS-1:0] ram_rdata;

  // Copy the layer context into local flops
  // The unit runs one cycle behind the sequencer's start and flush, so that the tables, the
  // tap walk and the ring fill read the context from registers of their own and no path starts
  // at the unit boundary.
  always_ff @(posedge clk) begin
    cfg <= layer.cfg;
    job <= layer.job;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= 1'b0;
      flush <= 1'b0;
    end else begin
      start <= layer.layer_start;
      flush <= layer.flush;
    end
  end

  assign plane_mode = (cfg.mode == MODE_PLANE);

  // Build the per-layer tables
  sqb_gather_taps u_taps (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start && !plane_mode),
      .k      (cfg.k),
      .gin    (cfg.gin),
      .pitch  (LIN_W'(cfg.in_pitch)),
      .built  (taps_built),
      .tap_dy (tap_dy),
      .tap_dx (tap_dx),
      .tap_off(tap_off)
  );

  // Accept issues once the tables are built
  // The sequencer's start drops ready at once, because the built flags of the last layer
  // only clear a cycle after the local start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer.spad_ready <= 1'b0;
    end else begin
      layer.spad_ready <= !layer.layer_start && !start && (plane_mode ? ring_built : taps_built);
    end
  end

  sqb_gather u_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .cfg           (cfg),
      .tap_dy        (tap_dy),
      .tap_dx        (tap_dx),
      .tap_off       (tap_off),
      .issue_valid   (issue.valid),
      .issue_cmd     (issue.cmd),
      .read_enable   (bin_read_enable),
      .read_line     (bin_read_line),
      .read_data     (ram_rdata[cfg.src]),
      .busy          (bin_busy),
      .out_valid     (bin_valid),
      .out_cmd       (bin_cmd),
      .out_data      (bin_data),
      .out_live      (bin_live),
      .out_live_count(bin_live_count)
  );

  sqb_plane_fetch #(
      .WIN_BUFFERS(WIN_BUFFERS)
  ) u_plane_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (start),
      .cfg           (cfg),
      .rows_done     (rows_done),
      .release_buffer(release_buffer),
      .built         (ring_built),
      .read_enable   (plane_read_enable),
      .read_line     (plane_read_line),
      .read_data     (ram_rdata[cfg.src]),
      .row_valid     (row_valid),
      .row_buffer    (row_buffer),
      .row_dy        (row_dy),
      .row_bytes     (row_bytes),
      .tile_done     (tile_done),
      .luma_rows     (layer.luma_rows),
      .release_limit (release_limit),
      .release_all   (release_all),
      .busy          (fetch_busy)
  );

  sqb_plane_gather #(
      .WIN_BUFFERS(WIN_BUFFERS)
  ) u_plane_gather (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (start),
      .cfg           (cfg),
      .issue_valid   (issue.valid),
      .issue_cmd     (issue.cmd),
      .row_valid     (row_valid),
      .row_buffer    (row_buffer),
      .row_dy        (row_dy),
      .row_bytes     (row_bytes),
      .tile_done     (tile_done),
      .release_buffer(release_buffer),
      .busy          (plane_busy),
      .out_valid     (plane_valid),
      .out_cmd       (plane_cmd),
      .out_segments  (plane_segments),
      .out_ones      (plane_ones)
  );

  sqb_luma_fill #(
      .FILL_BEATS(FILL_BEATS)
  ) u_luma_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .start        (start),
      .cfg          (cfg),
      .job          (job),
      .release_limit(release_limit),
      .release_all  (release_all),
      .req_valid    (luma_rd.req_valid),
      .req_ready    (luma_rd.req_ready),
      .req_addr     (luma_rd.req_addr),
      .req_beats    (luma_rd.req_beats),
      .rsp_valid    (luma_rd.rsp_valid),
      .rsp_data     (luma_rd.rsp_data),
      .write_valid  (fill_valid),
      .write_half   (fill_half),
      .write_line   (fill_line),
      .write_data   (fill_data),
      .write_grant  (fill_grant),
      .rows_done    (rows_done),
      .busy         (fill_busy)
  );

  sqb_dst_port #(
      .BANKS(BANKS)
  ) u_dst_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (dst.valid),
      .in_ready  (dst.ready),
      .in_bank   (dst.bank),
      .in_enable (dst.enable),
      .in_line   (dst.line),
      .in_data   (dst.data),
      .in_mask   (dst.mask),
      .idle      (dst.idle),
      .busy      (dst_busy),
      .ram_bank  (dst_bank),
      .ram_enable(dst_enable),
      .ram_write (dst_write),
      .ram_line  (dst_line),
      .ram_wdata (dst_wdata),
      .ram_rdata (ram_rdata)
  );

  sqb_spad_debug u_debug (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_req      (dbg.req),
      .in_write    (dbg.write),
      .in_addr     (dbg.addr),
      .in_wdata    (dbg.wdata),
      .rvalid      (dbg.rvalid),
      .rdata       (dbg.rdata),
      .ram_valid   (dbg_valid),
      .ram_bank    (dbg_bank),
      .ram_sub_bank(dbg_sub_bank),
      .ram_write   (dbg_write),
      .ram_line    (dbg_line),
      .ram_wdata   (dbg_wdata),
      .ram_grant   (dbg_grant),
      .ram_rdata   (ram_rdata[dbg_bank])
  );

  // Merge the gather reads of both modes
  assign gather_enable = bin_read_enable | plane_read_enable;

  always_comb begin
    for (int i = 0; i < SUB_BANKS; i++) begin
      gather_line[i] = bin_read_enable[i] ? bin_read_line[i] : plane_read_line[i];
    end
  end

  // Grant luma writes where the gather and destination leave room
  // The luma fill and the debug port yield to every sub-bank that the destination port may
  // drive, known from its registers, so neither grant waits on the destination handshake.
  assign fill_mask = fill_half ? 8'hF0 : 8'h0F;
  assign fill_grant = fill_valid && ((fill_mask & gather_enable) == '0)
      && ((fill_mask & dst_busy[cfg.src]) == '0);

  always_comb begin
    bank_used = dst_busy;
    bank_used[cfg.src] = bank_used[cfg.src] | gather_enable | (fill_valid ? fill_mask : '0);
  end

  assign dbg_grant = dbg_valid && !bank_used[dbg_bank][dbg_sub_bank];

  // Drive the sub-banks: gather, destination, luma fill, debug
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < SUB_BANKS; i++) begin
        ram_enable[b][i] = 1'b0;
        ram_write[b][i]  = 1'b0;
        ram_line[b][i]   = dbg_line;
        ram_wdata[b][i]  = dbg_wdata;
        if (gather_enable[i] && cfg.src == 1'(b)) begin
          ram_enable[b][i] = 1'b1;
          ram_line[b][i]   = gather_line[i];
        end else if (dst_enable[i] && dst_bank == 1'(b)) begin
          ram_enable[b][i] = 1'b1;
          ram_write[b][i]  = dst_write[i];
          ram_line[b][i]   = dst_line[i];
          ram_wdata[b][i]  = dst_wdata[i];
        end else if (fill_grant && fill_mask[i] && cfg.src == 1'(b)) begin
          ram_enable[b][i] = 1'b1;
          ram_write[b][i]  = 1'b1;
          ram_line[b][i]   = fill_line;
          ram_wdata[b][i]  = fill_data[i%QUAD_WORDS];
        end else if (dbg_grant && dbg_bank == 1'(b) && dbg_sub_bank == 3'(i)) begin
          ram_enable[b][i] = 1'b1;
          ram_write[b][i]  = dbg_write;
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    sqb_spad_bank u_bank (
        .clk   (clk),
        .enable(ram_enable[b]),
        .write (ram_write[b]),
        .line  (ram_line[b]),
        .wdata (ram_wdata[b]),
        .rdata (ram_rdata[b])
    );
  end

  // Select the vector of the active mode
  always_comb begin
    vec.valid = bin_valid || plane_valid;
    if (plane_valid) begin
      vec.cmd = plane_cmd;
      vec.data = plane_segments;
      vec.live = '1;
      vec.live_count = VW_W'(VEC_WORDS);
      vec.ones = plane_ones;
    end else begin
      vec.cmd = bin_cmd;
      vec.data = bin_data;
      vec.live = bin_live;
      vec.live_count = bin_live_count;
      vec.ones = '0;
    end
  end

  // Report idle once no work is left in the unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer.spad_idle <= 1'b1;
    end else begin
      layer.spad_idle <= !(issue.valid || bin_busy || bin_valid || plane_busy || plane_valid
          || fetch_busy || fill_busy || !dst.idle || dst.valid);
    end
  end
endmodule
