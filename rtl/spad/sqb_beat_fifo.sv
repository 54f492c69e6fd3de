// Luma beat FIFO in RAM

module sqb_beat_fifo #(
    parameter  int unsigned WIDTH   = 128,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data,
    output logic empty
);
  // The RAM read takes a cycle, so a head stage of three entries keeps one read in flight
  // while the consumer takes a beat every cycle
  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned HEAD_W = $clog2(HEAD_DEPTH + 1);

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic push;
  logic pop;
  logic ram_read;
  logic read_pending;
  logic [WIDTH-1:0] ram_data;

  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head;
  logic [HEAD_W-1:0] head_count;
  logic [HEAD_W-1:0] head_kept;

  assign in_ready = (ram_count != COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign out_valid = (head_count != '0);
  assign out_data = head[0];
  assign pop = out_valid && out_ready;
  assign empty = (ram_count == '0) && !read_pending && (head_count == '0);

  // Read ahead from registered counts only, so the consumer's pop stays off the RAM pins.
  // A row is read only after the cycle that wrote it, and a full RAM takes no write, so a
  // read never meets a write of the same row.
  assign ram_read = (ram_count != '0) && ((head_count + HEAD_W'(read_pending)) < HEAD_W'(HEAD_DEPTH));

  sqb_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .write     (push),
      .write_addr(write_ptr),
      .write_data(in_data),
      .read      (ram_read),
      .read_addr (read_ptr),
      .read_data (ram_data)
  );

  // Advance pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
      head_count <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + PTR_W'(1);
      end
      if (ram_read) begin
        read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + PTR_W'(1);
      end
      ram_count <= ram_count + COUNT_W'(push) - COUNT_W'(ram_read);
      read_pending <= ram_read;
      head_count <= head_count + HEAD_W'(read_pending) - HEAD_W'(pop);
    end
  end

  // Shift the head stage on a pop and place the arriving beat behind the kept ones
  assign head_kept = head_count - HEAD_W'(pop);

  for (genvar e = 0; e < HEAD_DEPTH; e++) begin : g_head
    if (e < HEAD_DEPTH - 1) begin : g_shift
      always_ff @(posedge clk) begin
        if (read_pending && head_kept == HEAD_W'(e)) begin
          head[e] <= ram_data;
        end else if (pop) begin
          head[e] <= head[e+1];
        end
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        if (read_pending && head_kept == HEAD_W'(e)) begin
          head[e] <= ram_data;
        end
      end
    end
  end
endmodule
