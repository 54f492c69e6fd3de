// Encoder reference window and motion compensation with flat ports (written by syn/enc_flat.py)

module sqb_enc_window_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frame interface
    input frame_cfg_t frame_cfg,
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // fetch_win interface
    input mb_pos_t fetch_win_pos,
    input logic fetch_win_take,
    input logic fetch_win_retire,
    output logic fetch_win_present,

    // rd_win interface
    output logic rd_win_req_valid,
    input logic rd_win_req_ready,
    output logic [AXI_AW-1:0] rd_win_req_addr,
    output logic [BURST_W-1:0] rd_win_req_beats,
    input logic rd_win_rsp_valid,
    input logic [AXI_DW-1:0] rd_win_rsp_data,
    input logic rd_win_rsp_last,

    // mc interface
    input logic mc_cmd_valid,
    output logic mc_cmd_ready,
    input logic mc_cmd_chroma,
    input mv_t mc_cmd_mv,
    input logic [MB_COL_W-1:0] mc_cmd_mx,
    input logic [MB_ROW_W-1:0] mc_cmd_my,
    output logic mc_pred_valid,
    output logic [3:0] mc_pred_row,
    output logic [AXI_DW-1:0] mc_pred_data,
    output logic mc_pred_last
);

  // Bundles of the unit
  sqb_enc_frame_if frame ();
  sqb_enc_fetch_if fetch_win ();
  sqb_enc_rdreq_if rd_win ();
  sqb_enc_win_if win ();
  sqb_enc_mc_if mc ();

  // Drive the inputs at the edge
  assign frame.cfg = frame_cfg;
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;
  assign fetch_win.pos = fetch_win_pos;
  assign fetch_win.take = fetch_win_take;
  assign fetch_win.retire = fetch_win_retire;
  assign rd_win.req_ready = rd_win_req_ready;
  assign rd_win.rsp_valid = rd_win_rsp_valid;
  assign rd_win.rsp_data = rd_win_rsp_data;
  assign rd_win.rsp_last = rd_win_rsp_last;
  assign mc.cmd_valid = mc_cmd_valid;
  assign mc.cmd_chroma = mc_cmd_chroma;
  assign mc.cmd_mv = mc_cmd_mv;
  assign mc.cmd_mx = mc_cmd_mx;
  assign mc.cmd_my = mc_cmd_my;

  sqb_enc_refwin u_refwin (
      .clk(clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch_win),
      .rd(rd_win),
      .win(win)
  );

  sqb_enc_mc u_mc (
      .clk(clk),
      .rst_n(rst_n),
      .frame(frame),
      .mc(mc),
      .win(win)
  );

  // Return the outputs at the edge
  assign fetch_win_present = fetch_win.present;
  assign rd_win_req_valid = rd_win.req_valid;
  assign rd_win_req_addr = rd_win.req_addr;
  assign rd_win_req_beats = rd_win.req_beats;
  assign mc_cmd_ready = mc.cmd_ready;
  assign mc_pred_valid = mc.pred_valid;
  assign mc_pred_row = mc.pred_row;
  assign mc_pred_data = mc.pred_data;
  assign mc_pred_last = mc.pred_last;
endmodule
