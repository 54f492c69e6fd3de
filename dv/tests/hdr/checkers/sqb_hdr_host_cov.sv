// HDR host port cover points

module sqb_hdr_host_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic s_axil_awvalid,
    input logic s_axil_arvalid,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    // Push and queue
    input logic push_request,
    input push_reason_e push_reason,
    input logic [1:0] level,
    input logic take,
    input logic aborting,

    // Committed writes
    input logic curve_write,
    input logic global_write,
    input logic ctrl_write,
    input logic [AXIL_DW-1:0] write_data,
    input logic write_bank,

    // Banks named by the running and queued frames
    input logic run_valid,
    input logic run_bank,
    input logic entry_bank_first,
    input logic entry_bank_second
);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_RESUME = 2;

  logic rst_n_q;
  logic running_names;
  logic queued_names;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  assign running_names = run_valid && (run_bank == write_bank);
  assign queued_names = ((level != '0) && (entry_bank_first == write_bank)) ||
      ((level == 2'(QUEUE_DEPTH)) && (entry_bank_second == write_bank));

  // Push outcomes
  c_push_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_OK);
  c_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_FULL);
  c_push_width :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_WIDTH);
  c_push_height :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_HEIGHT);
  c_push_exposures :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_request && push_reason == PUSH_EXPOSURES);
  c_push_ratio :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_RATIO);
  c_push_align :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_ALIGN);
  c_push_stride :
  cover property (@(posedge clk) disable iff (!rst_n) push_request && push_reason == PUSH_STRIDE);

  // Pushes that meet a take or an abort
  c_push_at_take :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_request && take && level == 2'(QUEUE_DEPTH));
  c_push_while_aborting :
  cover property (@(posedge clk) disable iff (!rst_n)
      push_request && aborting && push_reason == PUSH_OK);

  // Global settings written while a frame waits in the queue
  c_globals_while_queued :
  cover property (@(posedge clk) disable iff (!rst_n) global_write && level != '0);

  // Curve bank writes refused or taken
  c_bank_refused_running :
  cover property (@(posedge clk) disable iff (!rst_n) curve_write && running_names);
  c_bank_refused_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      curve_write && queued_names && !running_names);
  c_bank_refused_at_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      curve_write && take && entry_bank_first == write_bank);
  c_bank_write_while_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      curve_write && run_valid && !running_names && !queued_names);

  // Abort and resume in one write
  c_abort_with_resume :
  cover property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && write_data[CTRL_ABORT] && write_data[CTRL_RESUME]);

  // Register port errors
  c_axil_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && s_axil_bready && s_axil_bresp == RESP_SLVERR);
  c_axil_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rready && s_axil_rresp == RESP_SLVERR);

  // Register access offered in the first cycle after reset
  c_axil_after_reset :
  cover property (@(posedge clk) !rst_n_q && rst_n && (s_axil_awvalid || s_axil_arvalid));
endmodule
