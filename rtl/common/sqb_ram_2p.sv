// One-read one-write RAM wrapper

module sqb_ram_2p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic write,
    input logic [ADDR_W-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,
    input logic read,
    input logic [ADDR_W-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_MACRO = (BITS >= 2048) && (DEPTH > 16) && (DEPTH <= 64);
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_COUNT = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;

  if (USE_MACRO) begin : g_macro
    // Place 64x64 register files side by side
    logic [MACRO_COUNT*MACRO_BITS-1:0] macro_out;
    logic [MACRO_COUNT*MACRO_BITS-1:0] macro_wdata;
    logic [5:0] macro_waddr;
    logic [5:0] macro_raddr;

    assign macro_waddr = 6'(write_addr);
    assign macro_raddr = 6'(read_addr);
    assign macro_wdata = (MACRO_COUNT * MACRO_BITS)'(write_data);

    for (genvar m = 0; m < MACRO_COUNT; m++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (read),
          .raddr_in (macro_raddr),
          .rdata_out(macro_out[m*MACRO_BITS+:MACRO_BITS]),
          .wclk     (clk),
          .wen_in   (write),
          .waddr_in (macro_waddr),
          .wdata_in (macro_wdata[m*MACRO_BITS+:MACRO_BITS]),
          .wmask_in ('1)
      );
    end
    assign read_data = macro_out[WIDTH-1:0];
  end else begin : g_flops
    // Small arrays in flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write) begin
        storage[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        read_data <= storage[read_addr];
      end
    end
  end
endmodule
