// Performance counters of the last job

module sqb_host_perf
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer events
    input logic perf_start,
    input logic perf_run,
    input logic perf_issue,
    input logic [STALL_CAUSES-1:0] perf_stall,
    input logic perf_layer_end,
    input logic [5:0] perf_layer_index,
    input logic [31:0] perf_layer_cycles,
    input logic perf_gap_valid,
    input logic [31:0] perf_gap,

    // Counter values
    output logic [31:0] total_cycles,
    output logic [31:0] issue_cycles,
    output logic [STALL_CAUSES-1:0][31:0] stall_cycles,
    output logic [31:0] max_gap,
    output logic [31:0] layer_count,

    // Layer cycle reads
    input logic layer_read_start,
    input logic [5:0] layer_read_index,
    output logic layer_read_done,
    output logic [31:0] layer_read_data
);
  localparam int unsigned LAYER_ENTRIES = OPC_ENTRIES;

  logic gap_valid_q;
  logic [31:0] gap_q;
  logic [LAYER_ENTRIES-1:0] layer_written;
  logic read_pending;
  logic read_issued;
  logic [5:0] read_index;
  logic ram_enable;
  logic [5:0] ram_addr;
  logic [31:0] ram_rdata;

  // Count cycles of the running job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_cycles <= '0;
      issue_cycles <= '0;
      stall_cycles <= '0;
      layer_count  <= '0;
    end else if (perf_start) begin
      total_cycles <= 32'(perf_run);
      issue_cycles <= 32'(perf_run && perf_issue);
      for (int c = 0; c < STALL_CAUSES; c++) begin
        stall_cycles[c] <= 32'(perf_run && perf_stall[c]);
      end
      layer_count <= '0;
    end else begin
      if (perf_run) begin
        total_cycles <= total_cycles + 32'd1;
      end
      if (perf_run && perf_issue) begin
        issue_cycles <= issue_cycles + 32'd1;
      end
      for (int c = 0; c < STALL_CAUSES; c++) begin
        if (perf_run && perf_stall[c]) begin
          stall_cycles[c] <= stall_cycles[c] + 32'd1;
        end
      end
      if (perf_layer_end) begin
        layer_count <= layer_count + 32'd1;
      end
    end
  end

  // Track the largest layer gap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_valid_q <= 1'b0;
      max_gap <= '0;
    end else begin
      gap_valid_q <= perf_gap_valid && !perf_start;
      if (perf_start) begin
        max_gap <= '0;
      end else if (gap_valid_q && (gap_q > max_gap)) begin
        max_gap <= gap_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (perf_gap_valid) begin
      gap_q <= perf_gap;
    end
  end

  // Mark layers written since the job start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_written <= '0;
    end else if (perf_start) begin
      layer_written <= '0;
    end else if (perf_layer_end) begin
      layer_written[perf_layer_index] <= 1'b1;
    end
  end

  // Read layer cycles in cycles without a layer write
  assign read_issued = read_pending && !perf_layer_end;
  assign ram_enable = perf_layer_end || read_issued;
  assign ram_addr = perf_layer_end ? perf_layer_index : read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      layer_read_done <= 1'b0;
    end else begin
      layer_read_done <= read_issued;
      if (layer_read_start) begin
        read_pending <= 1'b1;
      end else if (read_issued) begin
        read_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (layer_read_start) begin
      read_index <= layer_read_index;
    end
  end

  assign layer_read_data = layer_written[read_index] ? ram_rdata : '0;

  sqb_ram_1p #(
      .DEPTH(LAYER_ENTRIES),
      .WIDTH(32)
  ) u_layer_ram (
      .clk   (clk),
      .enable(ram_enable),
      .write (perf_layer_end),
      .addr  (ram_addr),
      .wdata (perf_layer_cycles),
      .rdata (ram_rdata)
  );
endmodule
