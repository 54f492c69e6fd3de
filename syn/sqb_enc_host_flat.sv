// Encoder host port and frame control with flat ports (written by syn/enc_flat.py)

module sqb_enc_host_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports of sqb_enc_regs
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
    output logic irq,

    // stat interface
    input logic stat_mb_valid,
    input mb_kind_e stat_mb_kind,
    input logic [COST_W-1:0] stat_mb_cost,
    input logic stat_dropped,
    input logic stat_wait_stream,
    input logic [AXI_AW-1:0] stat_stream_bytes,

    // frame interface
    output frame_cfg_t frame_cfg,
    output logic frame_start,
    output logic frame_running,
    output logic frame_stop,

    // mb interface
    output logic mb_valid,
    input logic mb_ready,
    output mb_pos_t mb_pos,
    input logic mb_done,

    // fetch_win interface
    output mb_pos_t fetch_win_pos,
    output logic fetch_win_take,
    output logic fetch_win_retire,
    input logic fetch_win_present,

    // fetch_src interface
    output mb_pos_t fetch_src_pos,
    output logic fetch_src_take,
    output logic fetch_src_retire,
    input logic fetch_src_present,

    // fetch_side interface
    output mb_pos_t fetch_side_pos,
    output logic fetch_side_take,
    output logic fetch_side_retire,
    input logic fetch_side_present,

    // coef interface
    input logic coef_commit,
    input logic coef_space,
    input logic coef_taken,
    input logic coef_taken_last,

    // out interface
    input logic out_overflow,
    input logic out_flushed,

    // err_rd interface
    input logic err_rd_error,
    input stream_e err_rd_stream,
    input logic [1:0] err_rd_resp,
    input logic err_rd_idle,

    // err_wr interface
    input logic err_wr_error,
    input stream_e err_wr_stream,
    input logic [1:0] err_wr_resp,
    input logic err_wr_idle
);

  // Bundles of the unit
  sqb_enc_queue_if queue ();
  sqb_enc_ctl_if ctl ();
  sqb_enc_stat_if stat ();
  sqb_enc_frame_if frame ();
  sqb_enc_mb_if mb ();
  sqb_enc_fetch_if fetch_win ();
  sqb_enc_fetch_if fetch_src ();
  sqb_enc_fetch_if fetch_side ();
  sqb_enc_coef_if coef ();
  sqb_enc_out_if out ();
  sqb_enc_err_if err_rd ();
  sqb_enc_err_if err_wr ();

  // Drive the inputs at the edge
  assign stat.mb_valid = stat_mb_valid;
  assign stat.mb_kind = stat_mb_kind;
  assign stat.mb_cost = stat_mb_cost;
  assign stat.dropped = stat_dropped;
  assign stat.wait_stream = stat_wait_stream;
  assign stat.stream_bytes = stat_stream_bytes;
  assign mb.ready = mb_ready;
  assign mb.done = mb_done;
  assign fetch_win.present = fetch_win_present;
  assign fetch_src.present = fetch_src_present;
  assign fetch_side.present = fetch_side_present;
  assign coef.commit = coef_commit;
  assign coef.space = coef_space;
  assign coef.taken = coef_taken;
  assign coef.taken_last = coef_taken_last;
  assign out.overflow = out_overflow;
  assign out.flushed = out_flushed;
  assign err_rd.error = err_rd_error;
  assign err_rd.stream = err_rd_stream;
  assign err_rd.resp = err_rd_resp;
  assign err_rd.idle = err_rd_idle;
  assign err_wr.error = err_wr_error;
  assign err_wr.stream = err_wr_stream;
  assign err_wr.resp = err_wr_resp;
  assign err_wr.idle = err_wr_idle;

  sqb_enc_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .queue(queue),
      .ctl(ctl),
      .stat(stat)
  );

  sqb_enc_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .queue(queue),
      .ctl(ctl),
      .frame(frame),
      .mb(mb),
      .fetch_win(fetch_win),
      .fetch_src(fetch_src),
      .fetch_side(fetch_side),
      .coef(coef),
      .out(out),
      .err_rd(err_rd),
      .err_wr(err_wr)
  );

  // Return the outputs at the edge
  assign frame_cfg = frame.cfg;
  assign frame_start = frame.start;
  assign frame_running = frame.running;
  assign frame_stop = frame.stop;
  assign mb_valid = mb.valid;
  assign mb_pos = mb.pos;
  assign fetch_win_pos = fetch_win.pos;
  assign fetch_win_take = fetch_win.take;
  assign fetch_win_retire = fetch_win.retire;
  assign fetch_src_pos = fetch_src.pos;
  assign fetch_src_take = fetch_src.take;
  assign fetch_src_retire = fetch_src.retire;
  assign fetch_side_pos = fetch_side.pos;
  assign fetch_side_take = fetch_side.take;
  assign fetch_side_retire = fetch_side.retire;
endmodule
