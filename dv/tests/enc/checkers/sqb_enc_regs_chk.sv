// Encoder register port checker

module sqb_enc_regs_chk
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXIL_AW-1:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [AXIL_DW-1:0] s_axil_wdata,
    input logic [AXIL_DW/8-1:0] s_axil_wstrb,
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
    input logic s_axil_rready
);
  logic [1:0] addresses;
  logic [1:0] data;
  logic [1:0] reads;

  // Count writes and reads taken and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addresses <= '0;
      data <= '0;
      reads <= '0;
    end else begin
      addresses <= addresses + 2'(s_axil_awvalid && s_axil_awready) -
          2'(s_axil_bvalid && s_axil_bready);
      data <= data + 2'(s_axil_wvalid && s_axil_wready) - 2'(s_axil_bvalid && s_axil_bready);
      reads <= reads + 2'(s_axil_arvalid && s_axil_arready) - 2'(s_axil_rvalid && s_axil_rready);
    end
  end

  // No ready or response in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_response_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  // Requests held until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Responses held until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // One write and one read at a time
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) addresses <= 2'd1 && data <= 2'd1);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) reads <= 2'd1);

  // A response only for a request taken
  a_b_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> addresses == 2'd1 && data == 2'd1);

  a_r_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> reads == 2'd1);
endmodule
