// Packer request queue

module sqb_post_queue #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic busy
);
  // Two entries in flops ahead of the RAM
  localparam int unsigned AHEAD = 2;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_data;
  logic read_pending;

  logic [AHEAD_W-1:0] ahead;
  logic [AHEAD_W-1:0] ahead_after_pop;
  logic [1:0][WIDTH-1:0] ahead_data;
  logic head_index;
  logic fill_index;
  logic pop;
  logic bypass;
  logic fill;
  logic [WIDTH-1:0] fill_data;

  if (DEPTH != (1 << PTR_W)) begin : g_depth_check
    $error("sqb_post_queue: DEPTH must be a power of two");
  end

  assign out_valid = (ahead != '0);
  assign out_data = ahead_data[head_index];
  assign pop = out_valid && out_ready;
  assign in_ready = (stored != COUNT_W'(DEPTH));

  // Count the entries held or on their way from the RAM, less the one leaving
  assign ahead_after_pop = ahead + AHEAD_W'(read_pending) - AHEAD_W'(pop);

  // Read ahead whenever the flops will have room for the result
  assign ram_read = (stored != '0) && (ahead_after_pop < AHEAD_W'(AHEAD));

  // Skip the RAM while it is empty and nothing is on its way out of it
  assign bypass = in_valid && (stored == '0) && !read_pending && (ahead != AHEAD_W'(AHEAD));

  // A full RAM takes no write, so a write never meets a read of its own row
  assign ram_write = in_valid && in_ready && !bypass;

  sqb_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .write     (ram_write),
      .write_addr(write_ptr),
      .write_data(in_data),
      .read      (ram_read),
      .read_addr (read_ptr),
      .read_data (ram_data)
  );

  // Advance the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(ram_write);
      read_ptr <= read_ptr + PTR_W'(ram_read);
      stored <= stored + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      read_pending <= ram_read;
    end
  end

  // Fill the flops from the RAM or straight from the input
  // The flops are used in turn and a pop only moves the head index, so that the destination
  // ready, which decides the pop late in the cycle, never reaches their wide enables.
  assign fill = read_pending || bypass;
  assign fill_data = read_pending ? ram_data : in_data;
  assign fill_index = head_index ^ (ahead == AHEAD_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead <= '0;
      head_index <= 1'b0;
    end else begin
      ahead <= ahead + AHEAD_W'(fill) - AHEAD_W'(pop);
      head_index <= head_index ^ pop;
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      ahead_data[fill_index] <= fill_data;
    end
  end

  assign busy = (stored != '0) || read_pending || out_valid;
endmodule
