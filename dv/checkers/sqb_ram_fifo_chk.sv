// RAM FIFO handshake and occupancy invariants

module sqb_ram_fifo_chk #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 64,
    parameter bit BYPASS = 1'b1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned HEAD_DEPTH = 3,
    localparam int unsigned MAX_COUNT = (1 << COUNT_W) - 1,
    localparam int unsigned CAPACITY   = (DEPTH + HEAD_DEPTH < MAX_COUNT) ? DEPTH + HEAD_DEPTH : MAX_COUNT
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic ram_write,
    input logic ram_read,
    input logic [PTR_W-1:0] write_ptr,
    input logic [PTR_W-1:0] read_ptr,
    input logic [COUNT_W-1:0] ram_count,
    input logic read_pending,
    input logic [1:0] head_count,
    input logic bypass,
    input logic fill
);
  logic push;
  logic pop;
  logic [COUNT_W-1:0] tracked;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Check the RAM never reads the row it writes, whose read the macro leaves undefined
  a_ram_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write && ram_read |-> write_ptr != read_ptr);

  // Check the RAM is read only when it holds an entry and written only when it has a free row
  a_ram_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != '0);

  a_ram_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_count != COUNT_W'(DEPTH));

  a_ram_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= COUNT_W'(DEPTH));

  // Check the head entries and the read in flight stay within the head
  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      3'(head_count) + 3'(read_pending) <= 3'(HEAD_DEPTH));

  a_head_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> head_count != 2'(HEAD_DEPTH));

  // Check an entry passes the RAM only when nothing is in it or on its way out of it
  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass |-> BYPASS && push && ram_count == '0 && !read_pending);

  // Check the count is the sum of the RAM, the read in flight and the head, within the capacity
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(ram_count) + 32'(read_pending) + 32'(head_count));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= 32'(CAPACITY));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= '0;
    end else begin
      tracked <= tracked + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) count == tracked);

  // Check the output is valid exactly while the head holds an entry
  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (head_count != '0));

  // Check a refused output entry stays until taken. The sampled reset is in the antecedent too:
  // a reset derived from logic (a flush) has ended when the disable condition is read after the
  // clock edge, though it empties the FIFO at that edge.
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // Check a refused input is refused only for want of room
  a_in_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_ready |-> ram_count == COUNT_W'(DEPTH) || 32'(count) == 32'(CAPACITY));

  // Check the head is never left empty while the RAM holds an entry and no read is under way
  a_read_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_count != '0 && !read_pending && head_count == '0 |-> ram_read);

`ifndef SYNTHESIS
  // Check every entry leaves in the order it came, with its data
  logic [WIDTH-1:0] entries[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      entries.delete();
    end else begin
      if (pop) begin
        a_order :
        assert (entries.size() != 0 && out_data == entries[0])
        else $error("sqb_ram_fifo: entry %h left, %h expected", out_data, entries[0]);
        if (entries.size() != 0) begin
          void'(entries.pop_front());
        end
      end
      if (push) begin
        entries.push_back(in_data);
      end
    end
  end
`endif
endmodule
