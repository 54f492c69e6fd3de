// HDR read DMA cover points

module sqb_hdr_dma_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic grant,
    input logic [BURST_W-1:0] size,
    input logic split,
    input logic [$clog2(MAX_OUTSTANDING + 1)-1:0] outstanding,
    input logic beat,
    input logic beat_bad,
    input logic halt,
    input logic [READ_STREAMS-1:0] discarding
);
  // Bursts
  c_reads_outstanding_8 :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == MAX_OUTSTANDING);
  c_read_burst_16 :
  cover property (@(posedge clk) disable iff (!rst_n) grant && size == BURST_W'(MAX_BURST));
  c_read_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) grant && split);

  // Beats dropped after a stop or an error, and stale beats dropped at the next start
  c_read_drop :
  cover property (@(posedge clk) disable iff (!rst_n) beat && halt && !beat_bad);
  c_read_error_after_error :
  cover property (@(posedge clk) disable iff (!rst_n) beat && beat_bad && halt);
  c_stream_discard :
  cover property (@(posedge clk) disable iff (!rst_n) !start && discarding != '0);
endmodule
