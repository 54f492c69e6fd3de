// Line buffers and same-colour window

module sqb_hdr_window
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    sqb_hdr_cfg_if.unit cfg,
    sqb_hdr_tone_if.window tone,
    sqb_hdr_win_if.window win
);
  localparam int unsigned LATENCY = 5;
  localparam int unsigned CELL_W = 2 * PIX_W;
  localparam int unsigned WORD_W = BEAT_PIXELS * CELL_W;
  localparam int unsigned LANE_W = $clog2(BEAT_PIXELS);
  localparam int unsigned BUFFER_W = $clog2(LINE_BUFFERS);
  localparam int unsigned COLUMNS = WINDOW_ROWS;
  localparam int unsigned CENTRE_COLUMN = 2;
  localparam int unsigned EDGE = 2;
  localparam int unsigned COMPARE_W = DIM_W + 1;

  typedef struct packed {
    logic [PIX_W-1:0] current;
    logic [PIX_W-1:0] reference;
  } cell_t;

  typedef logic [BEAT_PIXELS-1:0][CELL_W-1:0] word_t;

  typedef struct packed {
    logic [PIX_W-1:0] current;
    logic [PIX_W-1:0] difference;
  } tap_t;

  // Same-colour rows of one column: four rows up, the centre row and the newest row
  typedef struct packed {
    tap_t top;
    tap_t middle;
    tap_t bottom;
  } column_t;

  logic [COMPARE_W-1:0] width;
  logic [COMPARE_W-1:0] height;
  logic [COMPARE_W-1:0] in_x;
  logic [COMPARE_W-1:0] in_y;
  logic [LANE_W-1:0] in_lane;
  logic [LINE_ADDR_W-1:0] in_word;
  cell_t in_cell;

  logic in_write;
  logic phase_read;
  logic row_read;
  logic read_top;
  logic read_middle;
  logic [BUFFER_W-1:0] top_buffer;
  logic [BUFFER_W-1:0] middle_buffer;
  logic [BUFFER_W-1:0] write_buffer;

  logic s1_valid;
  out_pos_t s1_pos;
  cell_t s1_cell;
  logic s1_emit;
  logic s1_top_is_bottom;
  logic s1_top_is_middle;
  logic s1_bottom_is_middle;
  logic s1_bottom_is_top;
  logic s1_left_is_newest;
  logic s1_left_is_centre;
  logic s1_right_is_centre;
  logic s1_right_is_oldest;
  logic s1_read_top;
  logic s1_read_middle;
  logic [BUFFER_W-1:0] s1_top_buffer;
  logic [BUFFER_W-1:0] s1_middle_buffer;

  logic [LINE_BUFFERS-1:0] read_request;
  logic [LINE_BUFFERS-1:0] write_request;
  logic [LINE_ADDR_W-1:0] read_addr;
  logic [LINE_ADDR_W-1:0] write_addr;
  word_t gather;
  word_t line_data[LINE_BUFFERS];

  logic s2_valid;
  out_pos_t s2_pos;
  cell_t s2_cell;
  logic s2_emit;
  logic s2_top_is_bottom;
  logic s2_top_is_middle;
  logic s2_bottom_is_middle;
  logic s2_bottom_is_top;
  logic s2_left_is_newest;
  logic s2_left_is_centre;
  logic s2_right_is_centre;
  logic s2_right_is_oldest;
  logic s2_read_top;
  logic s2_read_middle;
  logic [BUFFER_W-1:0] s2_top_buffer;
  logic [BUFFER_W-1:0] s2_middle_buffer;

  word_t next_top;
  word_t next_middle;
  word_t current_top;
  word_t current_middle;
  word_t word_top;
  word_t word_middle;
  cell_t line_top;
  cell_t line_middle;
  cell_t pick_top;
  cell_t pick_bottom;

  logic s3_valid;
  out_pos_t s3_pos;
  logic s3_emit;
  logic s3_left_is_newest;
  logic s3_left_is_centre;
  logic s3_right_is_centre;
  logic s3_right_is_oldest;
  cell_t s3_top;
  cell_t s3_middle;
  cell_t s3_bottom;
  column_t entering;

  logic s4_valid;
  out_pos_t s4_pos;
  logic s4_emit;
  logic s4_left_is_newest;
  logic s4_left_is_centre;
  logic s4_right_is_centre;
  logic s4_right_is_oldest;
  column_t columns[COLUMNS];
  logic [PIX_W-1:0] column_reference[CENTRE_COLUMN+1];
  column_t left;
  column_t centre;
  column_t right;

  // Widen the slot position for comparison with the frame size
  assign width = COMPARE_W'(cfg.frame.width);
  assign height = COMPARE_W'(cfg.frame.height);
  assign in_x = COMPARE_W'(tone.pos.x);
  assign in_y = COMPARE_W'(tone.pos.y);
  assign in_lane = tone.pos.x[LANE_W-1:0];
  assign in_word = LINE_ADDR_W'(tone.pos.x >> LANE_W);

  // Force the reference to zero when the frame has none
  assign in_cell.current = tone.current;
  assign in_cell.reference = cfg.frame.ref_enable ? tone.reference : '0;

  // Writes fall on lane 7 or a row's last pixel, reads on lane 0 or the first flush slot, so no
  // slot both reads and writes a buffer. Every access follows its slot by one cycle, so two
  // accesses to one macro never meet.
  assign in_write = tone.valid && !tone.pos.flush &&
      (in_lane == LANE_W'(BEAT_PIXELS - 1) || in_x + COMPARE_W'(1) == width);
  assign phase_read = tone.valid && in_lane == '0 && in_x + COMPARE_W'(BEAT_PIXELS) < width;
  assign row_read = tone.valid && in_x == width && in_y <= height;
  assign read_middle = (phase_read && in_y >= COMPARE_W'(2)) || (row_read && in_y >= COMPARE_W'(1));
  assign read_top = (phase_read && in_y >= COMPARE_W'(4)) || (row_read && in_y >= COMPARE_W'(3));
  assign top_buffer = phase_read ? tone.pos.y[BUFFER_W-1:0] :
      tone.pos.y[BUFFER_W-1:0] + BUFFER_W'(1);
  assign middle_buffer = top_buffer ^ BUFFER_W'(2);
  assign write_buffer = tone.pos.y[BUFFER_W-1:0];

  // Register the slot and its mirror selects
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      s1_valid <= 1'b0;
      s1_read_top <= 1'b0;
      s1_read_middle <= 1'b0;
      read_request <= '0;
      write_request <= '0;
    end else begin
      s1_valid <= tone.valid;
      s1_read_top <= read_top;
      s1_read_middle <= read_middle;
      for (int b = 0; b < LINE_BUFFERS; b++) begin
        read_request[b] <= (read_top && top_buffer == BUFFER_W'(b)) ||
            (read_middle && middle_buffer == BUFFER_W'(b));
        write_request[b] <= in_write && write_buffer == BUFFER_W'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tone.valid) begin
      s1_pos.x <= tone.pos.x;
      s1_pos.y <= tone.pos.y;
      s1_cell <= in_cell;
      s1_emit <= in_x >= COMPARE_W'(EDGE) && in_y >= COMPARE_W'(EDGE);
      s1_top_is_bottom <= in_y == COMPARE_W'(EDGE);
      s1_top_is_middle <= in_y == COMPARE_W'(EDGE + 1);
      s1_bottom_is_middle <= in_y == height;
      s1_bottom_is_top <= in_y == height + COMPARE_W'(1);
      s1_left_is_newest <= in_x == COMPARE_W'(EDGE);
      s1_left_is_centre <= in_x == COMPARE_W'(EDGE + 1);
      s1_right_is_centre <= in_x == width;
      s1_right_is_oldest <= in_x == width + COMPARE_W'(1);
    end
    if (read_top || read_middle) begin
      read_addr <= phase_read ? in_word + LINE_ADDR_W'(1) : '0;
      s1_top_buffer <= top_buffer;
      s1_middle_buffer <= middle_buffer;
    end
    if (in_write) begin
      write_addr <= in_word;
    end
    if (tone.valid && !tone.pos.flush) begin
      gather[in_lane] <= in_cell;
    end
  end

  // Line buffers
  for (genvar b = 0; b < LINE_BUFFERS; b++) begin : g_line
    sqb_ram_1p #(
        .DEPTH(LINE_WORDS),
        .WIDTH(WORD_W)
    ) u_line (
        .clk   (clk),
        .enable(read_request[b] || write_request[b]),
        .write (write_request[b]),
        .addr  (write_request[b] ? write_addr : read_addr),
        .wdata (gather),
        .rdata (line_data[b])
    );
  end

  // Follow the reads to their data
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      s2_valid <= 1'b0;
      s2_read_top <= 1'b0;
      s2_read_middle <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_read_top <= s1_read_top;
      s2_read_middle <= s1_read_middle;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_pos <= s1_pos;
      s2_cell <= s1_cell;
      s2_emit <= s1_emit;
      s2_top_is_bottom <= s1_top_is_bottom;
      s2_top_is_middle <= s1_top_is_middle;
      s2_bottom_is_middle <= s1_bottom_is_middle;
      s2_bottom_is_top <= s1_bottom_is_top;
      s2_left_is_newest <= s1_left_is_newest;
      s2_left_is_centre <= s1_left_is_centre;
      s2_right_is_centre <= s1_right_is_centre;
      s2_right_is_oldest <= s1_right_is_oldest;
    end
    if (s1_read_top || s1_read_middle) begin
      s2_top_buffer <= s1_top_buffer;
      s2_middle_buffer <= s1_middle_buffer;
    end
  end

  // Take a word at lane 0 and shift one pixel out per slot
  assign word_top = s2_pos.x[LANE_W-1:0] == '0 ? next_top : current_top;
  assign word_middle = s2_pos.x[LANE_W-1:0] == '0 ? next_middle : current_middle;
  assign line_top = word_top[0];
  assign line_middle = word_middle[0];

  always_ff @(posedge clk) begin
    if (s2_read_top) begin
      next_top <= line_data[s2_top_buffer];
    end
    if (s2_read_middle) begin
      next_middle <= line_data[s2_middle_buffer];
    end
    if (s2_valid) begin
      current_top <= word_top >> CELL_W;
      current_middle <= word_middle >> CELL_W;
    end
  end

  // Mirror rows at the top and bottom edges
  always_comb begin
    pick_top = line_top;
    if (s2_top_is_bottom) begin
      pick_top = s2_cell;
    end else if (s2_top_is_middle) begin
      pick_top = line_middle;
    end
    pick_bottom = s2_cell;
    if (s2_bottom_is_middle) begin
      pick_bottom = line_middle;
    end else if (s2_bottom_is_top) begin
      pick_bottom = line_top;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_pos <= s2_pos;
      s3_emit <= s2_emit;
      s3_left_is_newest <= s2_left_is_newest;
      s3_left_is_centre <= s2_left_is_centre;
      s3_right_is_centre <= s2_right_is_centre;
      s3_right_is_oldest <= s2_right_is_oldest;
      s3_top <= pick_top;
      s3_middle <= line_middle;
      s3_bottom <= pick_bottom;
    end
  end

  // Take the differences as the column enters
  always_comb begin
    entering.top.current = s3_top.current;
    entering.top.difference = s3_top.current >= s3_top.reference ?
        s3_top.current - s3_top.reference : s3_top.reference - s3_top.current;
    entering.middle.current = s3_middle.current;
    entering.middle.difference = s3_middle.current >= s3_middle.reference ?
        s3_middle.current - s3_middle.reference : s3_middle.reference - s3_middle.current;
    entering.bottom.current = s3_bottom.current;
    entering.bottom.difference = s3_bottom.current >= s3_bottom.reference ?
        s3_bottom.current - s3_bottom.reference : s3_bottom.reference - s3_bottom.current;
  end

  // Shift the window one column per slot
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_pos <= s3_pos;
      s4_emit <= s3_emit;
      s4_left_is_newest <= s3_left_is_newest;
      s4_left_is_centre <= s3_left_is_centre;
      s4_right_is_centre <= s3_right_is_centre;
      s4_right_is_oldest <= s3_right_is_oldest;
      columns[0] <= entering;
      column_reference[0] <= s3_middle.reference;
      for (int c = 1; c < COLUMNS; c++) begin
        columns[c] <= columns[c-1];
      end
      for (int c = 1; c <= CENTRE_COLUMN; c++) begin
        column_reference[c] <= column_reference[c-1];
      end
    end
  end

  // Mirror columns at the left and right edges
  always_comb begin
    centre = columns[CENTRE_COLUMN];
    left   = columns[COLUMNS-1];
    if (s4_left_is_newest) begin
      left = columns[0];
    end else if (s4_left_is_centre) begin
      left = columns[CENTRE_COLUMN];
    end
    right = columns[0];
    if (s4_right_is_centre) begin
      right = columns[CENTRE_COLUMN];
    end else if (s4_right_is_oldest) begin
      right = columns[COLUMNS-1];
    end
  end

  // Emit the pixel two rows and two columns back
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      win.valid <= 1'b0;
    end else begin
      win.valid <= s4_valid && s4_emit;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid && s4_emit) begin
      win.pos.x <= s4_pos.x - X_W'(EDGE);
      win.pos.y <= s4_pos.y - Y_W'(EDGE);
      win.current <= {
        right.bottom.current,
        centre.bottom.current,
        left.bottom.current,
        right.middle.current,
        centre.middle.current,
        left.middle.current,
        right.top.current,
        centre.top.current,
        left.top.current
      };
      win.difference <= {
        right.bottom.difference,
        centre.bottom.difference,
        left.bottom.difference,
        right.middle.difference,
        centre.middle.difference,
        left.middle.difference,
        right.top.difference,
        centre.top.difference,
        left.top.difference
      };
      win.reference <= column_reference[CENTRE_COLUMN];
    end
  end
endmodule
