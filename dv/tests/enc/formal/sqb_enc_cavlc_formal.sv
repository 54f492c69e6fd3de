// Entropy coder proof harness

module sqb_enc_cavlc_formal
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame control
    input frame_cfg_t cfg,
    input logic start,
    input logic stop,

    // Rows from mode decision
    input logic wr_valid,
    input logic [COEF_ROW_W-1:0] wr_row,
    input logic [COEF_W-1:0] wr_data,
    input logic commit,

    // Stream writer
    input logic bits_ready
);
  sqb_enc_frame_if frame ();
  sqb_enc_coef_if coef ();
  sqb_enc_bits_if bits ();
  sqb_enc_stat_if stat ();

  logic booted = 1'b0;
  frame_cfg_t held_cfg;
  logic held_stop;
  logic header_written;
  logic [MB_ADDR_W-1:0] next_commit_addr;
  logic [1:0] held_mbs;
  coef_header_t written_header;

  // Drive the free inputs
  assign frame.cfg = cfg;
  assign frame.start = start;
  assign frame.stop = stop;
  assign frame.running = 1'b1;
  assign coef.wr_valid = wr_valid;
  assign coef.wr_row = wr_row;
  assign coef.wr_data = wr_data;
  assign coef.commit = commit;
  assign bits.ready = bits_ready;
  assign written_header = wr_data;

  sqb_enc_cavlc u_cavlc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .coef (coef),
      .bits (bits),
      .stat (stat)
  );

  // Start in reset
  always_ff @(posedge clk) begin
    booted <= 1'b1;
  end

  always_comb begin
    if (!booted) begin
      a_boot_reset : assume (!rst_n);
    end
  end

  // Follow mode decision's side: one header row per MB before its commit, addresses in order
  always_ff @(posedge clk) begin
    held_cfg  <= cfg;
    held_stop <= rst_n && stop;
    if (!rst_n) begin
      header_written <= 1'b0;
      next_commit_addr <= '0;
      held_mbs <= '0;
    end else begin
      held_mbs <= held_mbs + 2'(commit) - 2'(coef.taken);
      if (commit) begin
        header_written <= 1'b0;
        next_commit_addr <= next_commit_addr + MB_ADDR_W'(1);
      end else if (wr_valid && (wr_row == COEF_ROW_W'(COEF_ROW_HEADER))) begin
        header_written <= 1'b1;
      end
      if (start) begin
        next_commit_addr <= '0;
        header_written <= 1'b0;
      end
    end
  end

  always_comb begin
    if (booted && !start) begin
      a_cfg_held : assume (cfg == held_cfg);
      a_stop_held : assume (!held_stop || stop);
    end
    a_commit_with_space : assume (!commit || (coef.space && header_written && !wr_valid));
    // Frame control starts a frame once every MB of the last one is taken
    a_no_start_with_work : assume (!start || (!commit && !wr_valid && (held_mbs == '0)));
    a_rows_in_range : assume (!wr_valid || (wr_row < COEF_ROW_W'(COEF_ROWS)));
    if (wr_valid && (wr_row == COEF_ROW_W'(COEF_ROW_HEADER))) begin
      a_header_once : assume (!header_written);
      a_header_order : assume (written_header.addr == next_commit_addr);
      a_header_kind : assume ((written_header.kind == KIND_SKIP) || (written_header.kind == KIND_INTER)
          || (written_header.kind == KIND_I4X4));
      a_header_empty : assume (written_header.cbp == '0);
    end
  end

  // Check the unit
  sqb_enc_cavlc_prop u_prop (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .commit     (commit),
      .taken      (coef.taken),
      .filled     (u_cavlc.filled),
      .write_half (u_cavlc.write_half),
      .read_half  (u_cavlc.read_half),
      .done       (coef.taken && !u_cavlc.drop),
      .done_addr  (u_cavlc.header.addr),
      .stop       (stop),
      .busy       (u_cavlc.state != '0)
  );
endmodule
