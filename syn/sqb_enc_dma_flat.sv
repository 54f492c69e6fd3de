// Encoder DMA and fetch buffers with flat ports (written by syn/enc_flat.py)

module sqb_enc_dma_flat
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports of sqb_enc_dma_rd
    output logic [AXI_AW-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [AXI_IDW-1:0] m_axi_rid,
    input logic [AXI_DW-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    output logic m_axi_rready,

    // Ports of sqb_enc_dma_wr
    output logic [AXI_AW-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_DW-1:0] m_axi_wdata,
    output logic [AXI_STRBW-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [AXI_IDW-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,

    // frame interface
    input frame_cfg_t frame_cfg,
    input logic frame_start,
    input logic frame_running,
    input logic frame_stop,

    // rd_win interface
    input logic rd_win_req_valid,
    output logic rd_win_req_ready,
    input logic [AXI_AW-1:0] rd_win_req_addr,
    input logic [BURST_W-1:0] rd_win_req_beats,
    output logic rd_win_rsp_valid,
    output logic [AXI_DW-1:0] rd_win_rsp_data,
    output logic rd_win_rsp_last,

    // err_rd interface
    output logic err_rd_error,
    output stream_e err_rd_stream,
    output logic [1:0] err_rd_resp,
    output logic err_rd_idle,

    // rec interface
    input logic rec_wr_valid,
    input logic rec_wr_chroma,
    input logic [3:0] rec_wr_row,
    input logic [MB_COL_W-1:0] rec_wr_mx,
    input logic [AXI_DW-1:0] rec_wr_data,
    input logic rec_commit,
    output logic rec_space,

    // out interface
    input logic [$clog2(STREAM_BEATS+1)-1:0] out_level,
    input logic out_final_beat,
    input logic out_beat_valid,
    output logic out_beat_ready,
    input logic [AXI_DW-1:0] out_beat_data,
    input logic [AXI_STRBW-1:0] out_beat_strb,
    input logic out_beat_last,
    input logic out_overflow,

    // err_wr interface
    output logic err_wr_error,
    output stream_e err_wr_stream,
    output logic [1:0] err_wr_resp,
    output logic err_wr_idle,

    // fetch_src interface
    input mb_pos_t fetch_src_pos,
    input logic fetch_src_take,
    input logic fetch_src_retire,
    output logic fetch_src_present,

    // src interface
    input logic src_rd_valid,
    input logic src_rd_chroma,
    input logic [3:0] src_rd_row,
    output logic [AXI_DW-1:0] src_rd_data,

    // fetch_side interface
    input mb_pos_t fetch_side_pos,
    input logic fetch_side_take,
    input logic fetch_side_retire,
    output logic fetch_side_present,

    // side interface
    output logic side_valid,
    input logic side_ready,
    output side_rec_t side_rec
);

  // Bundles of the unit
  sqb_enc_frame_if frame ();
  sqb_enc_rdreq_if rd_win ();
  sqb_enc_rdreq_if rd_src ();
  sqb_enc_rdreq_if rd_side ();
  sqb_enc_err_if err_rd ();
  sqb_enc_rec_if rec ();
  sqb_enc_out_if out ();
  sqb_enc_err_if err_wr ();
  sqb_enc_fetch_if fetch_src ();
  sqb_enc_src_if src ();
  sqb_enc_fetch_if fetch_side ();
  sqb_enc_side_if side ();

  // Drive the inputs at the edge
  assign frame.cfg = frame_cfg;
  assign frame.start = frame_start;
  assign frame.running = frame_running;
  assign frame.stop = frame_stop;
  assign rd_win.req_valid = rd_win_req_valid;
  assign rd_win.req_addr = rd_win_req_addr;
  assign rd_win.req_beats = rd_win_req_beats;
  assign rec.wr_valid = rec_wr_valid;
  assign rec.wr_chroma = rec_wr_chroma;
  assign rec.wr_row = rec_wr_row;
  assign rec.wr_mx = rec_wr_mx;
  assign rec.wr_data = rec_wr_data;
  assign rec.commit = rec_commit;
  assign out.level = out_level;
  assign out.final_beat = out_final_beat;
  assign out.beat_valid = out_beat_valid;
  assign out.beat_data = out_beat_data;
  assign out.beat_strb = out_beat_strb;
  assign out.beat_last = out_beat_last;
  assign out.overflow = out_overflow;
  assign fetch_src.pos = fetch_src_pos;
  assign fetch_src.take = fetch_src_take;
  assign fetch_src.retire = fetch_src_retire;
  assign src.rd_valid = src_rd_valid;
  assign src.rd_chroma = src_rd_chroma;
  assign src.rd_row = src_rd_row;
  assign fetch_side.pos = fetch_side_pos;
  assign fetch_side.take = fetch_side_take;
  assign fetch_side.retire = fetch_side_retire;
  assign side.ready = side_ready;

  sqb_enc_dma_rd u_dma_rd (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .frame(frame),
      .rd_win(rd_win),
      .rd_src(rd_src),
      .rd_side(rd_side),
      .err(err_rd)
  );

  sqb_enc_dma_wr u_dma_wr (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .frame(frame),
      .rec(rec),
      .out(out),
      .err(err_wr)
  );

  sqb_enc_srcbuf u_srcbuf (
      .clk(clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch_src),
      .rd(rd_src),
      .src(src)
  );

  sqb_enc_side u_side (
      .clk(clk),
      .rst_n(rst_n),
      .frame(frame),
      .fetch(fetch_side),
      .rd(rd_side),
      .side(side)
  );

  // Return the outputs at the edge
  assign rd_win_req_ready = rd_win.req_ready;
  assign rd_win_rsp_valid = rd_win.rsp_valid;
  assign rd_win_rsp_data = rd_win.rsp_data;
  assign rd_win_rsp_last = rd_win.rsp_last;
  assign err_rd_error = err_rd.error;
  assign err_rd_stream = err_rd.stream;
  assign err_rd_resp = err_rd.resp;
  assign err_rd_idle = err_rd.idle;
  assign rec_space = rec.space;
  assign out_beat_ready = out.beat_ready;
  assign err_wr_error = err_wr.error;
  assign err_wr_stream = err_wr.stream;
  assign err_wr_resp = err_wr.resp;
  assign err_wr_idle = err_wr.idle;
  assign fetch_src_present = fetch_src.present;
  assign src_rd_data = src.rd_data;
  assign fetch_side_present = fetch_side.present;
  assign side_valid = side.valid;
  assign side_rec = side.rec;
endmodule
