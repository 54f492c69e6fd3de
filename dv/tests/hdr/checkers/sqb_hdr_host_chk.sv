// HDR host port invariants

module sqb_hdr_host_chk
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register port
    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [AXIL_AW-1:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic [AXIL_DW-1:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,

    // Interrupt
    input logic irq,
    input logic [3:0] int_status,
    input logic [3:0] int_enable,

    // Queue and running frame
    input logic [1:0] level,
    input logic entry_bank_first,
    input logic entry_bank_second,
    input logic queue_valid,
    input logic run_valid,
    input logic run_bank,
    input logic ctl_abort,
    input logic ctl_resume,

    // Push checks
    input logic push_request,
    input logic [5:0] check_fail,
    input logic [5:0] check_fail_q,

    // Curve requests
    input logic table_req_valid,
    input logic table_req_write,
    input logic [AXIL_AW-1:0] table_req_addr
);
  localparam int unsigned BANK_BIT = 13;

  logic aw_open;
  logic w_open;
  logic ar_open;
  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;
  logic write_bank;
  logic landing;
  logic landing_bank;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire = s_axil_bvalid && s_axil_bready;
  assign r_fire = s_axil_rvalid && s_axil_rready;
  assign write_bank = table_req_addr[BANK_BIT];

  // Track the open write and read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      ar_open <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_open <= 1'b1;
      end else if (b_fire) begin
        aw_open <= 1'b0;
      end
      if (w_fire) begin
        w_open <= 1'b1;
      end else if (b_fire) begin
        w_open <= 1'b0;
      end
      if (ar_fire) begin
        ar_open <= 1'b1;
      end else if (r_fire) begin
        ar_open <= 1'b0;
      end
    end
  end

  // Check the port is closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Check the master holds its requests
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Check the slave holds its responses
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Check one write and one read at a time
  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_open);
  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> !w_open);
  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_open);
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open && w_open);
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open);

  // Check the queue level
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 2'd2);
  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid == (level != 2'd0));

  // Check no curve write lands in a bank in use
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   table_req_valid && table_req_write |->
                   !(run_valid && run_bank == write_bank) &&
                   !(level != 2'd0 && entry_bank_first == write_bank) &&
                   !(level == 2'd2 && entry_bank_second == write_bank));

  // Check the write also misses every bank in use in the cycle it lands in the curve table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landing <= 1'b0;
    end else begin
      landing <= table_req_valid && table_req_write;
    end
    landing_bank <= write_bank;
  end

  a_bank_free_landing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   landing |-> !(run_valid && run_bank == landing_bank) &&
                   !(level != 2'd0 && entry_bank_first == landing_bank) &&
                   !(level == 2'd2 && entry_bank_second == landing_bank));

  // Check a push sees the checks of the staged frame, not those of an earlier one
  a_checks_current :
  assert property (@(posedge clk) disable iff (!rst_n) push_request |-> check_fail_q == check_fail);

  // Check the interrupt line
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  // Check abort and resume are single pulses that never meet
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !ctl_abort);
  a_resume_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_resume |=> !ctl_resume);
  a_abort_wins :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_abort && ctl_resume));
endmodule
