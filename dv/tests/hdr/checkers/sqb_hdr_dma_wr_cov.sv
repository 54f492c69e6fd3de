// HDR write DMA cover points

module sqb_hdr_dma_wr_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic stats_phase,
    input logic [BURST_W-1:0] size,
    input logic split,
    input logic [$clog2(MAX_OUTSTANDING + 1)-1:0] pending,
    input logic w_take,
    input logic w_stats,
    input logic [AXI_STRBW-1:0] w_strobe,
    input logic drain,
    input logic record_valid,
    input logic record_ready
);
  // Bursts
  c_write_burst_16 :
  cover property (@(posedge clk) disable iff (!rst_n)
      grant && !stats_phase && size == BURST_W'(MAX_BURST));
  c_write_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) grant && split);
  c_writes_outstanding_8 :
  cover property (@(posedge clk) disable iff (!rst_n) pending == MAX_OUTSTANDING);
  c_record_burst :
  cover property (@(posedge clk) disable iff (!rst_n) grant && stats_phase);

  // A row's last beat with the strobes of its live pixels only
  c_write_partial_beat :
  cover property (@(posedge clk) disable iff (!rst_n) w_take && !w_stats && w_strobe != '1);

  // Beats of a stopped frame dropped from the buffer
  c_write_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain);

  // The record waits for room in the OUT buffer or for the last row beat
  c_record_held :
  cover property (@(posedge clk) disable iff (!rst_n) record_valid && !record_ready);
endmodule
