// Motion compensation unit harness

module sqb_enc_mc_tb
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frame settings
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,
    input logic [1:0] frame_type,
    input logic [DIM_W-1:0] frame_width,
    input logic [DIM_W-1:0] frame_height,
    input logic [AXI_AW-1:0] ref_luma,
    input logic [AXI_AW-1:0] ref_chroma,
    input logic [AXI_AW-1:0] ref_stride,

    // Fetch progress as frame control drives it
    input logic [MB_ADDR_W-1:0] pos_addr,
    input logic [MB_COL_W-1:0] pos_mx,
    input logic [MB_ROW_W-1:0] pos_my,
    input logic [6:0] pos_flags,
    input logic fetch_take,
    input logic fetch_retire,
    output logic fetch_present,

    // Window reads
    output logic rd_req_valid,
    input logic rd_req_ready,
    output logic [AXI_AW-1:0] rd_req_addr,
    output logic [BURST_W-1:0] rd_req_beats,
    input logic rd_rsp_valid,
    input logic [AXI_DW-1:0] rd_rsp_data,
    input logic rd_rsp_last,

    // Commands and predictions
    input logic cmd_valid,
    output logic cmd_ready,
    input logic cmd_chroma,
    input logic signed [MV_W-1:0] cmd_mv_x,
    input logic signed [MV_W-1:0] cmd_mv_y,
    input logic [MB_COL_W-1:0] cmd_mx,
    input logic [MB_ROW_W-1:0] cmd_my,
    output logic pred_valid,
    output logic [3:0] pred_row,
    output logic [AXI_DW-1:0] pred_data,
    output logic pred_last,

    output logic [DIM_W-1:0] max_width
);
  sqb_enc_frame_if frame ();
  sqb_enc_fetch_if fetch ();
  sqb_enc_rdreq_if rd ();
  sqb_enc_win_if win ();
  sqb_enc_mc_if mc ();

  assign max_width = DIM_W'(MAX_WIDTH);

  // Frame settings
  always_comb begin
    frame.cfg = '0;
    frame.cfg.frame_type = frame_type_e'(frame_type);
    frame.cfg.width = frame_width;
    frame.cfg.height = frame_height;
    frame.cfg.ref_luma = ref_luma;
    frame.cfg.ref_chroma = ref_chroma;
    frame.cfg.ref_stride = ref_stride;
  end
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;

  // Fetch handshakes
  always_comb begin
    fetch.pos = '0;
    fetch.pos.addr = pos_addr;
    fetch.pos.mx = pos_mx;
    fetch.pos.my = pos_my;
    {fetch.pos.first_in_slice, fetch.pos.last_in_slice, fetch.pos.last_in_frame,
     fetch.pos.avail_a, fetch.pos.avail_b, fetch.pos.avail_c, fetch.pos.avail_d} = pos_flags;
  end
  assign fetch.take = fetch_take;
  assign fetch.retire = fetch_retire;
  assign fetch_present = fetch.present;

  // Read requests and beats
  assign rd_req_valid = rd.req_valid;
  assign rd.req_ready = rd_req_ready;
  assign rd_req_addr = rd.req_addr;
  assign rd_req_beats = rd.req_beats;
  assign rd.rsp_valid = rd_rsp_valid;
  assign rd.rsp_data = rd_rsp_data;
  assign rd.rsp_last = rd_rsp_last;

  // Commands and predictions
  assign mc.cmd_valid = cmd_valid;
  assign cmd_ready = mc.cmd_ready;
  assign mc.cmd_chroma = cmd_chroma;
  assign mc.cmd_mv = '{y: cmd_mv_y, x: cmd_mv_x};
  assign mc.cmd_mx = cmd_mx;
  assign mc.cmd_my = cmd_my;
  assign pred_valid = mc.pred_valid;
  assign pred_row = mc.pred_row;
  assign pred_data = mc.pred_data;
  assign pred_last = mc.pred_last;

  sqb_enc_refwin u_refwin (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch),
      .rd   (rd),
      .win  (win)
  );

  sqb_enc_mc u_mc (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame),
      .mc   (mc),
      .win  (win)
  );
endmodule
