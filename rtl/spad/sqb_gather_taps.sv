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

  // Write the words of the current tap
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (state == TAPS_BUILD && ENTRY_W'(e) >= first_entry && ENTRY_W'(e) < end_entry) begin
        tap_dy[e]  <= dy;
        tap_dx[e]  <= dx;
        tap_off[e] <= entry_base + OFF_W'(e);
      end
    end
  end
endmodule
