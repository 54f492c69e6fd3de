// Single-port RAM wrapper

module sqb_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_TALL = (BITS >= 4096) && (WIDTH <= 39) && (DEPTH > 64);
  localparam bit USE_WIDE = (BITS >= 4096) && (DEPTH <= 64);
  localparam bit USE_LINE = (BITS >= 4096) && (WIDTH > 39) && (DEPTH > 64) && (DEPTH <= 256);
  localparam int unsigned TALL_ROWS = 2048;
  localparam int unsigned TALL_BITS = 39;
  localparam int unsigned TALL_COUNT = (DEPTH + TALL_ROWS - 1) / TALL_ROWS;
  localparam int unsigned WIDE_BITS = 256;
  localparam int unsigned WIDE_COUNT = (WIDTH + WIDE_BITS - 1) / WIDE_BITS;

  if (USE_TALL) begin : g_tall
    // Stack 2048x39 macros in depth
    localparam int unsigned SEL_W = (TALL_COUNT > 1) ? $clog2(TALL_COUNT) : 1;
    logic [TALL_COUNT-1:0][TALL_BITS-1:0] macro_out;
    logic [SEL_W-1:0] select;
    logic [10:0] macro_addr;
    logic [TALL_BITS-1:0] macro_wdata;

    if (TALL_COUNT > 1) begin : g_select
      assign select = SEL_W'(addr >> 11);
    end else begin : g_single
      assign select = '0;
    end
    assign macro_addr  = 11'(addr);
    assign macro_wdata = TALL_BITS'(wdata);

    for (genvar m = 0; m < TALL_COUNT; m++) begin : g_macro
      fakeram7_2048x39 u_macro (
          .rd_out (macro_out[m]),
          .addr_in(macro_addr),
          .we_in  (write),
          .wd_in  (macro_wdata),
          .clk    (clk),
          .ce_in  (enable && (select == SEL_W'(m)))
      );
    end

    // Select the macro that was read. A single macro is read directly, so that no select value
    // falls past the end.
    if (TALL_COUNT > 1) begin : g_read_select
      logic [SEL_W-1:0] select_q;

      always_ff @(posedge clk) begin
        if (enable && !write) begin
          select_q <= select;
        end
      end
      assign rdata = WIDTH'(macro_out[select_q]);
    end else begin : g_read_single
      assign rdata = WIDTH'(macro_out[0]);
    end
  end else if (USE_WIDE) begin : g_wide
    // Place 64x256 macros side by side
    logic [WIDE_COUNT*WIDE_BITS-1:0] macro_out;
    logic [WIDE_COUNT*WIDE_BITS-1:0] macro_wdata;
    logic [5:0] macro_addr;

    assign macro_addr  = 6'(addr);
    assign macro_wdata = (WIDE_COUNT * WIDE_BITS)'(wdata);

    for (genvar m = 0; m < WIDE_COUNT; m++) begin : g_macro
      fakeram7_64x256 u_macro (
          .rd_out (macro_out[m*WIDE_BITS+:WIDE_BITS]),
          .addr_in(macro_addr),
          .we_in  (write),
          .wd_in  (macro_wdata[m*WIDE_BITS+:WIDE_BITS]),
          .clk    (clk),
          .ce_in  (enable)
      );
    end
    assign rdata = macro_out[WIDTH-1:0];
  end else if (USE_LINE) begin : g_line
    // Place 256x256 macros side by side
    logic [WIDE_COUNT*WIDE_BITS-1:0] macro_out;
    logic [WIDE_COUNT*WIDE_BITS-1:0] macro_wdata;
    logic [7:0] macro_addr;

    assign macro_addr  = 8'(addr);
    assign macro_wdata = (WIDE_COUNT * WIDE_BITS)'(wdata);

    for (genvar m = 0; m < WIDE_COUNT; m++) begin : g_macro
      fakeram7_256x256 u_macro (
          .rd_out (macro_out[m*WIDE_BITS+:WIDE_BITS]),
          .addr_in(macro_addr),
          .we_in  (write),
          .wd_in  (macro_wdata[m*WIDE_BITS+:WIDE_BITS]),
          .clk    (clk),
          .ce_in  (enable)
      );
    end
    assign rdata = macro_out[WIDTH-1:0];
  end else begin : g_flops
    // Small arrays in flops
    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          storage[addr] <= wdata;
        end else begin
          rdata <= storage[addr];
        end
      end
    end
  end
endmodule
