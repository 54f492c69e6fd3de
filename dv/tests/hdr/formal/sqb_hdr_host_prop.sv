// Host port proof properties

module sqb_hdr_host_prop (
    input logic clk,
    input logic rst_n,

    // Curve write as it lands
    input logic write_valid,
    input logic write_bank,

    // Banks named by the running and the queued frames
    input logic run_valid,
    input logic run_bank,
    input logic [1:0] level,
    input logic first_bank,
    input logic second_bank,

    // Curve write refused
    input logic write_refused
);
  // No curve write lands in a bank in use
  always_ff @(posedge clk) begin
    if (rst_n && write_valid) begin
      p_bank_running : assert (!(run_valid && run_bank == write_bank));
      p_bank_first : assert (!(level != 2'd0 && first_bank == write_bank));
      p_bank_second : assert (!(level == 2'd2 && second_bank == write_bank));
    end
  end

  // Reach a write into the free bank while a frame waits, and a refused write while one runs
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_write_beside : cover (write_valid && level != 2'd0);
      c_refused : cover (write_refused && run_valid);
    end
  end
endmodule
