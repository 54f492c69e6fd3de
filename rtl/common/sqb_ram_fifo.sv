// FIFO in a one-read one-write RAM with a read-ahead head

module sqb_ram_fifo #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 64,
    parameter bit BYPASS = 1'b1,  // an empty FIFO may pass an entry around the RAM
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count       // entries held, RAM and head together
);
  // The RAM holds DEPTH entries and three flop entries at the head read ahead, because the RAM
  // read takes a cycle and is decided from registered counts alone. The entries are capped where
  // the count's width cannot reach DEPTH + 3, which a DEPTH just below a power of two meets.
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned MAX_COUNT = (1 << COUNT_W) - 1;
  localparam int unsigned CAPACITY = (DEPTH + HEAD_DEPTH < MAX_COUNT) ? DEPTH + HEAD_DEPTH : MAX_COUNT;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic ram_room;
  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic read_pending;
  logic [WIDTH-1:0] ram_data;

  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head;
  logic [1:0] head_count;
  logic [1:0] head_index;
  logic [1:0] tail_index;
  logic fill;
  logic [WIDTH-1:0] fill_data;

  // Step a pointer or a head index, wrapping at the end
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  function automatic logic [1:0] next_index(logic [1:0] index);
    return (index == 2'(HEAD_DEPTH - 1)) ? 2'd0 : index + 2'd1;
  endfunction

  // Take an entry while the RAM has a free row, from registered counts only
  assign ram_room = (ram_count != COUNT_W'(DEPTH));

  if (CAPACITY < DEPTH + HEAD_DEPTH) begin : g_capped
    assign in_ready = ram_room && (count != COUNT_W'(CAPACITY));
  end else begin : g_full_depth
    assign in_ready = ram_room;
  end

  assign push = in_valid && in_ready;
  assign out_valid = (head_count != '0);
  assign pop = out_valid && out_ready;

  // Pass an entry straight to the head while the RAM is empty and nothing is on its way out of it
  if (BYPASS) begin : g_bypass
    assign bypass = push && (ram_count == '0) && !read_pending && (head_count != 2'(HEAD_DEPTH));
    assign fill_data = read_pending ? ram_data : in_data;
  end else begin : g_through_ram
    assign bypass = 1'b0;
    assign fill_data = ram_data;
  end

  // Read ahead whenever the head and the read in flight leave room, from registered counts only,
  // so the consumer's pop stays off the RAM pins. A row is read only after the cycle that wrote
  // it, and a full RAM takes no write, so a read never meets a write of the same row.
  assign ram_write = push && !bypass;
  assign ram_read  = (ram_count != '0) && (3'(head_count) + 3'(read_pending) < 3'(HEAD_DEPTH));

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

  // Advance pointers, indices and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      read_pending <= 1'b0;
      head_count <= '0;
      head_index <= '0;
      tail_index <= '0;
      count <= '0;
    end else begin
      if (ram_write) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (ram_read) begin
        read_ptr <= next_ptr(read_ptr);
      end
      if (fill) begin
        tail_index <= next_index(tail_index);
      end
      if (pop) begin
        head_index <= next_index(head_index);
      end
      ram_count <= ram_count + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      read_pending <= ram_read;
      head_count <= head_count + 2'(fill) - 2'(pop);
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Fill the head entries in turn; a pop only moves the head index, so the consumer's ready never
  // reaches the wide enables. The read and the bypass leave the head room for what they bring.
  assign fill = read_pending || bypass;

  for (genvar e = 0; e < HEAD_DEPTH; e++) begin : g_head
    always_ff @(posedge clk) begin
      if (fill && (tail_index == 2'(e))) begin
        head[e] <= fill_data;
      end
    end
  end

  // Show the oldest entry from its flop
  always_comb begin
    case (head_index)
      2'd1: out_data = head[1];
      2'd2: out_data = head[2];
      default: out_data = head[0];
    endcase
  end
endmodule
