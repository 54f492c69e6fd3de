// Synchronous FIFO

module sqb_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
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
    output logic [COUNT_W-1:0] count
);
  // The head entry has its own register, so out_data comes straight from a flop and the
  // body holds the other DEPTH - 1 entries
  localparam int unsigned BODY_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int unsigned PTR_W = (BODY_DEPTH > 1) ? $clog2(BODY_DEPTH) : 1;

  logic [WIDTH-1:0] storage[BODY_DEPTH];
  logic [WIDTH-1:0] body_data;
  logic [WIDTH-1:0] head_data;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic push;
  logic pop;
  logic take_body;
  logic bypass;
  logic body_push;

  assign in_ready = (count != COUNT_W'(DEPTH));
  assign out_valid = (count != '0);
  assign out_data = head_data;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Refill the head from the body, or straight from the input when the body is empty
  assign take_body = pop && (count > COUNT_W'(1));
  assign bypass = push && ((count == '0) || (pop && (count == COUNT_W'(1))));
  assign body_push = push && !bypass;

  // Advance pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (body_push) begin
        write_ptr <= (write_ptr == PTR_W'(BODY_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (take_body) begin
        read_ptr <= (read_ptr == PTR_W'(BODY_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Write every accepted entry. The slot at write_ptr is free whenever in_ready is high,
  // so the late bypass term stays off the wide write enable.
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_ptr] <= in_data;
    end
  end

  // Select the body entry by compare, because a body of 2^n - 1 entries leaves one pointer
  // value without an entry, and a plain read would be undefined there
  always_comb begin
    body_data = storage[0];
    for (int entry = 1; entry < BODY_DEPTH; entry++) begin
      if (read_ptr == PTR_W'(entry)) begin
        body_data = storage[entry];
      end
    end
  end

  // Load the head
  always_ff @(posedge clk) begin
    if (take_body) begin
      head_data <= body_data;
    end else if (bypass) begin
      head_data <= in_data;
    end
  end
endmodule
