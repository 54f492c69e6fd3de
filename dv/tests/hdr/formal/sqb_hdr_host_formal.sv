// Host port proof harness

module sqb_hdr_host_formal
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_rready,

    // Stream heads
    input logic [READ_STREAMS-1:0] px_valid,

    // DMA status
    input logic rd_idle,
    input logic rd_error,
    input logic wr_credit,
    input logic wr_done,
    input logic wr_idle,
    input logic wr_error
);
  sqb_hdr_queue_if queue ();
  sqb_hdr_ctl_if ctl ();
  sqb_hdr_table_if table_bus ();
  sqb_hdr_cfg_if cfg ();
  sqb_hdr_curve_if curve ();
  sqb_hdr_px_if px_e0 ();
  sqb_hdr_px_if px_e1 ();
  sqb_hdr_px_if px_e2 ();
  sqb_hdr_px_if px_ref ();
  sqb_hdr_slot_if slot ();
  sqb_hdr_rd_if rd ();
  sqb_hdr_wr_if wr ();

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [AXIL_DW-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic irq;
  logic booted = 1'b0;

  // Drive the free inputs
  assign px_e0.valid = px_valid[0];
  assign px_e1.valid = px_valid[1];
  assign px_e2.valid = px_valid[2];
  assign px_ref.valid = px_valid[3];
  assign px_e0.data = '0;
  assign px_e1.data = '0;
  assign px_e2.data = '0;
  assign px_ref.data = '0;
  assign rd.idle = rd_idle;
  assign rd.error = rd_error;
  assign rd.error_stream = STREAM_E0;
  assign rd.error_resp = RESP_SLVERR;
  assign wr.credit = wr_credit;
  assign wr.done = wr_done;
  assign wr.idle = wr_idle;
  assign wr.error = wr_error;
  assign wr.error_stream = STREAM_OUT;
  assign wr.error_resp = RESP_SLVERR;

  sqb_hdr_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .queue         (queue),
      .ctl           (ctl),
      .table_bus     (table_bus),
      .irq           (irq)
  );

  sqb_hdr_curves u_curves (
      .clk      (clk),
      .rst_n    (rst_n),
      .table_bus(table_bus),
      .cfg      (cfg),
      .curve    (curve)
  );

  // Frame control takes frames and names the running bank
  sqb_hdr_ctrl u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .queue (queue),
      .ctl   (ctl),
      .cfg   (cfg),
      .px_e0 (px_e0),
      .px_e1 (px_e1),
      .px_e2 (px_e2),
      .px_ref(px_ref),
      .slot  (slot),
      .rd    (rd),
      .wr    (wr)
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

  // Check the unit
  sqb_hdr_host_prop u_prop (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(u_curves.request_valid && u_curves.request_write),
      .write_bank(u_curves.request_bank),
      .run_valid(ctl.run_valid),
      .run_bank(cfg.frame.bank),
      .level(u_regs.level),
      .first_bank(u_regs.entry[0].bank),
      .second_bank(u_regs.entry[1].bank),
      .write_refused (u_regs.write_commit && u_regs.write_mapped && u_regs.bank_busy &&
                      u_regs.aw_addr[AXIL_AW-1:12] != '0)
  );
endmodule
