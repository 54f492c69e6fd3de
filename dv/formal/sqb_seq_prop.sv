// Sequencer proof properties

module sqb_seq_prop
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic issue_valid,
    input mode_e cfg_mode,
    input logic cfg_src,
    input logic [1:0] bank_busy,
    input logic [1:0] slot_free,
    input logic loop_active,
    input logic src_busy
);
  // Bank rule at every issue, plane layers included
  always_ff @(posedge clk) begin
    if (rst_n && issue_valid) begin
      p_bank_rule : assert (!bank_busy[cfg_src]);
    end
  end

  // Never hold a running layer on the bank rule
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_bank_stall : assert (!(loop_active && src_busy));
    end
  end

  // Clean state at every job start
  always_ff @(posedge clk) begin
    if (rst_n && job_start) begin
      p_start_slots : assert (slot_free == 2'b11);
      p_start_banks : assert (bank_busy == 2'b00);
    end
  end

  // Reach a layer issue and a job start after one
  logic issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= 1'b0;
    end else if (issue_valid) begin
      issued <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_issue : cover (issue_valid && cfg_mode == MODE_BIN);
      c_next_job : cover (job_start && issued);
    end
  end
endmodule
