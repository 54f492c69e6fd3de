// Window tap table

module sqb_gather_taps
  import sqb_pkg::*;
#(
    localparam int unsigned ENTRIES = MAX_CHUNKS * VEC_WORDS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES + 1),
    localparam int unsigned OFF_W   = LIN_W
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [2:0] k,
    input logic [3:0] gin,
    input logic [LIN_W-1:0] pitch,
    output logic built,
    output logic [ENTRIES-1:0][2:0] tap_dy,
    output logic [ENTRIES-1:0][2:0] tap_dx,
    output logic [ENTRIES-1:0][OFF_W-1:0] tap_off
);
  typedef enum logic {
    TAPS_IDLE,
    TAPS_BUILD
  } taps_state_e;

  taps_state_e state;
  logic [2:0] dy;
  logic [2:0] dx;
  logic [ENTRY_W-1:0] first_entry;
  logic [ENTRY_W-1:0] end_entry;
  logic [OFF_W-1:0] entry_base;
  logic [OFF_W-1:0] next_row_base;
  logic [OFF_W-ENTRY_W-1:0] base_high;
  logic [OFF_W-ENTRY_W-1:0] base_high_next;
  logic last_tap;

  assign last_tap = (dy == k - 3'd1) && (dx == k - 3'd1);

  // Walk the taps, one per cycle
  // Keep the tap's start less its first entry in entry_base, so that writing the table adds only
  // the entry number. A window holds at most MAX_WINDOW_WORDS words, so end_entry never wraps.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TAPS_IDLE;
      built <= 1'b0;
      dy <= '0;
      dx <= '0;
      first_entry <= '0;
      end_entry <= '0;
      entry_base <= '0;
      next_row_base <= '0;
    end else if (start) begin
      state <= TAPS_BUILD;
      built <= 1'b0;
      dy <= '0;
      dx <= '0;
      first_entry <= '0;
      end_entry <= ENTRY_W'(gin);
      entry_base <= '0;
      next_row_base <= pitch;
    end else if (state == TAPS_BUILD) begin
      first_entry <= end_entry;
      end_entry   <= end_entry + ENTRY_W'(gin);
      if (last_tap) begin
        state <= TAPS_IDLE;
        built <= 1'b1;
      end else if (dx == k - 3'd1) begin
        dx <= '0;
        dy <= dy + 3'd1;
        next_row_base <= next_row_base + pitch;
        entry_base <= next_row_base - OFF_W'(end_entry);
      end else begin
        dx <= dx + 3'd1;
      end
    end
  end

  // Increment the upper bits of the base once for all entries
  // Each entry adds its number to the lower bits and picks the upper bits by the carry. Left as
  // one add per entry, synthesis shares a carry chain across the entries and misses the clock.
  assign base_high = entry_base[OFF_W-1:ENTRY_W];
  assign base_high_next = base_high + 1'b1;

  // Write the words of the current tap
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic [ENTRY_W:0] low_sum;

    assign low_sum = {1'b0, entry_base[ENTRY_W-1:0]} + (ENTRY_W + 1)'(e);

    always_ff @(posedge clk) begin
      if (state == TAPS_BUILD && ENTRY_W'(e) >= first_entry && ENTRY_W'(e) < end_entry) begin
        tap_dy[e]  <= dy;
        tap_dx[e]  <= dx;
        tap_off[e] <= {low_sum[ENTRY_W] ? base_high_next : base_high, low_sum[ENTRY_W-1:0]};
      end
    end
  end
endmodule
