// Intra prediction unit harness

module sqb_enc_intra_tb
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame settings
    input logic frame_start,
    input logic frame_running,
    input logic [1:0] frame_type,
    input logic [DIM_W-1:0] frame_width,
    input logic [DIM_W-1:0] frame_height,
    input logic [7:0] frame_slice_rows,

    // Macroblock start and neighbours
    input logic mb_start,
    input logic [MB_ADDR_W-1:0] pos_addr,
    input logic [MB_COL_W-1:0] pos_mx,
    input logic [MB_ROW_W-1:0] pos_my,
    input logic [6:0] pos_flags,
    output logic nb_valid,
    output logic [$bits(nb_info_t)-1:0] nb_a,
    output logic [$bits(nb_info_t)-1:0] nb_b,
    output logic [$bits(nb_info_t)-1:0] nb_c,
    output logic [$bits(nb_info_t)-1:0] nb_d,

    // Prediction requests
    input logic req_valid,
    output logic req_ready,
    input logic [1:0] req_kind,
    input logic [3:0] req_mode,
    input logic [3:0] req_block,
    output logic pred_valid,
    output logic [3:0] pred_row,
    output logic [AXI_DW-1:0] pred_data,
    output logic pred_avail,
    output logic pred_last,

    // Reconstructed blocks of the I4x4 loop
    input logic blk_valid,
    input logic [3:0] blk_index,
    input logic [AXI_DW-1:0] blk_data,

    // Commit
    input logic commit_valid,
    input logic [2:0] commit_kind,
    input logic signed [MV_W-1:0] commit_mv_x,
    input logic signed [MV_W-1:0] commit_mv_y,
    input logic [63:0] commit_modes,

    // Reconstruction rows
    input logic rec_wr_valid,
    input logic rec_wr_chroma,
    input logic [3:0] rec_wr_row,
    input logic [MB_COL_W-1:0] rec_wr_mx,
    input logic [AXI_DW-1:0] rec_wr_data,
    input logic rec_commit,

    output logic [DIM_W-1:0] max_width
);
  sqb_enc_frame_if frame ();
  sqb_enc_intra_if intra ();
  sqb_enc_rec_if rec ();

  assign max_width = DIM_W'(MAX_WIDTH);

  // Frame settings
  always_comb begin
    frame.cfg = '0;
    frame.cfg.frame_type = frame_type_e'(frame_type);
    frame.cfg.width = frame_width;
    frame.cfg.height = frame_height;
    frame.cfg.slice_rows = frame_slice_rows;
  end
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = 1'b0;

  // Start and neighbours
  always_comb begin
    intra.pos = '0;
    intra.pos.addr = pos_addr;
    intra.pos.mx = pos_mx;
    intra.pos.my = pos_my;
    {intra.pos.first_in_slice, intra.pos.last_in_slice, intra.pos.last_in_frame,
     intra.pos.avail_a, intra.pos.avail_b, intra.pos.avail_c, intra.pos.avail_d} = pos_flags;
  end
  assign intra.mb_start = mb_start;
  assign nb_valid = intra.nb_valid;
  assign nb_a = intra.nb_a;
  assign nb_b = intra.nb_b;
  assign nb_c = intra.nb_c;
  assign nb_d = intra.nb_d;

  // Requests and predictions
  assign intra.req_valid = req_valid;
  assign req_ready = intra.req_ready;
  assign intra.req_kind = pred_kind_e'(req_kind);
  assign intra.req_mode = req_mode;
  assign intra.req_block = req_block;
  assign pred_valid = intra.pred_valid;
  assign pred_row = intra.pred_row;
  assign pred_data = intra.pred_data;
  assign pred_avail = intra.pred_avail;
  assign pred_last = intra.pred_last;

  // Blocks, commit and reconstruction rows
  assign intra.blk_valid = blk_valid;
  assign intra.blk_index = blk_index;
  assign intra.blk_data = blk_data;
  assign intra.commit_valid = commit_valid;
  assign intra.commit_kind = mb_kind_e'(commit_kind);
  assign intra.commit_mv = '{y: commit_mv_y, x: commit_mv_x};
  assign intra.commit_modes = commit_modes;
  assign rec.wr_valid = rec_wr_valid;
  assign rec.wr_chroma = rec_wr_chroma;
  assign rec.wr_row = rec_wr_row;
  assign rec.wr_mx = rec_wr_mx;
  assign rec.wr_data = rec_wr_data;
  assign rec.commit = rec_commit;

  sqb_enc_intra u_intra (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .intra(intra),
      .rec  (rec)
  );
endmodule
