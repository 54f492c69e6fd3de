// Entropy coder proof properties

module sqb_enc_cavlc_prop
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic commit,
    input logic taken,
    input logic [1:0] filled,
    input logic write_half,
    input logic read_half,
    input logic done,
    input logic [MB_ADDR_W-1:0] done_addr,
    input logic stop,
    input logic busy
);
  localparam int unsigned TALLY_W = 16;

  logic [TALLY_W-1:0] commits;
  logic [TALLY_W-1:0] takens;
  logic [MB_ADDR_W-1:0] next_addr;
  logic [1:0] coded;

  // Count commits and releases, and the address the next coded MB must carry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits <= '0;
      takens <= '0;
      next_addr <= '0;
      coded <= '0;
    end else begin
      commits <= commits + TALLY_W'(commit);
      takens <= takens + TALLY_W'(taken);
      if (start) begin
        next_addr <= '0;
      end else if (taken) begin
        next_addr <= next_addr + MB_ADDR_W'(1);
      end
      if (done && (coded != 2'd3)) begin
        coded <= coded + 2'd1;
      end
    end
  end

  // Every committed MB is taken exactly once: none lost, none twice, never more than two held
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_taken_once : assert (commits == takens + TALLY_W'(filled));
      p_two_halves : assert (filled <= 2'd2);
      p_halves_follow : assert ((write_half ^ read_half) == filled[0]);
      p_busy_holds_half : assert (!busy || (filled != '0));
    end
  end

  // MBs are coded in the order they were committed
  always_ff @(posedge clk) begin
    if (rst_n && !start) begin
      p_in_order : assert (!done || (done_addr == next_addr));
    end
  end

  // Reach three coded MBs, and a stop
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_three_coded : cover (coded == 2'd3);
      c_stop_release : cover (stop && taken && (filled == 2'd2));
    end
  end
endmodule
