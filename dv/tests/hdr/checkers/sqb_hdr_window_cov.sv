// Window cover points

module sqb_hdr_window_cov
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [DIM_W-1:0] width,
    input logic row_mirror,
    input logic top_is_bottom,
    input logic top_is_middle,
    input logic bottom_is_middle,
    input logic bottom_is_top,
    input logic column_mirror,
    input logic left_is_newest,
    input logic left_is_centre,
    input logic right_is_centre,
    input logic right_is_oldest,
    input logic reuse_write
);
  // Row mirrors at the top and bottom edges
  c_mirror_row_0 :
  cover property (@(posedge clk) disable iff (!rst_n) row_mirror && top_is_bottom);
  c_mirror_row_1 :
  cover property (@(posedge clk) disable iff (!rst_n) row_mirror && top_is_middle);
  c_mirror_row_last :
  cover property (@(posedge clk) disable iff (!rst_n) row_mirror && bottom_is_middle);
  c_mirror_row_next_to_last :
  cover property (@(posedge clk) disable iff (!rst_n) row_mirror && bottom_is_top);

  // Column mirrors at the left and right edges
  c_mirror_column_0 :
  cover property (@(posedge clk) disable iff (!rst_n) column_mirror && left_is_newest);
  c_mirror_column_1 :
  cover property (@(posedge clk) disable iff (!rst_n) column_mirror && left_is_centre);
  c_mirror_column_last :
  cover property (@(posedge clk) disable iff (!rst_n) column_mirror && right_is_centre);
  c_mirror_column_next_to_last :
  cover property (@(posedge clk) disable iff (!rst_n) column_mirror && right_is_oldest);

  // A line buffer written again with a later row
  c_line_buffer_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) reuse_write);

  // A frame of the build's widest size
  c_window_widest :
  cover property (@(posedge clk) disable iff (!rst_n) start && 32'(width) == MAX_WIDTH);
endmodule
