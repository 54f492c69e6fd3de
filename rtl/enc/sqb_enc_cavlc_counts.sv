// CAVLC neighbour counts

module sqb_enc_cavlc_counts
  import sqb_enc_pkg::*;
  import sqb_enc_vlc_pkg::*;
(
    input logic clk,
    input mb_kind_e kind,
    input logic [5:0] cbp,
    input logic [15:0][COUNT_W-1:0] luma_counts,
    input logic [7:0][COUNT_W-1:0] chroma_counts,
    input logic avail_a,
    input logic avail_b,
    input logic [MB_COL_W-1:0] mb_x,
    input logic store_read,
    input logic store_write,
    input logic above_load,
    input logic [STEP_W-1:0] step,
    output logic [1:0] table_index
);
  localparam int unsigned STORE_W = 8 * COUNT_W;
  localparam int unsigned STORE_BANK_DEPTH = (MAX_MB_COLS > 64) ? 64 : MAX_MB_COLS;
  localparam int unsigned STORE_BANKS = MAX_MB_COLS / STORE_BANK_DEPTH;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_BANK_DEPTH);
  localparam int unsigned STORE_BANK_W = (STORE_BANKS > 1) ? $clog2(STORE_BANKS) : 1;
  localparam logic [COUNT_W-1:0] PCM_COUNT = COUNT_W'(16);

  logic [3:0] cbp_luma;
  logic [1:0] cbp_chroma;
  logic [STORE_W-1:0] store_write_data;
  logic [STORE_W-1:0] store_read_data;
  logic [STORE_BANKS-1:0][STORE_W-1:0] store_bank_data;
  logic [STORE_BANK_W-1:0] store_bank;
  logic [STORE_BANK_W-1:0] store_read_bank;
  logic [STORE_ADDR_W-1:0] store_addr;
  logic [3:0][COUNT_W-1:0] above_luma;
  logic [1:0][1:0][COUNT_W-1:0] above_chroma;
  logic [3:0][COUNT_W-1:0] left_luma;
  logic [1:0][1:0][COUNT_W-1:0] left_chroma;
  logic [15:0][COUNT_W-1:0] current_luma;
  logic [1:0][3:0][COUNT_W-1:0] current_chroma;

  assign cbp_luma   = cbp[3:0];
  assign cbp_chroma = cbp[5:4];

  // Counts of the MB row above, one entry per MB column, in banks of 64 columns so that each bank
  // maps to a register file
  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_store
    sqb_ram_2p #(
        .DEPTH(STORE_BANK_DEPTH),
        .WIDTH(STORE_W)
    ) u_store (
        .clk       (clk),
        .write     (store_write && (store_bank == bank)),
        .write_addr(store_addr),
        .write_data(store_write_data),
        .read      (store_read && (store_bank == bank)),
        .read_addr (store_addr),
        .read_data (store_bank_data[bank])
    );
  end

  if (STORE_BANKS > 1) begin : g_bank_select
    assign store_bank = mb_x[MB_COL_W-1:STORE_ADDR_W];
  end else begin : g_one_bank
    // A narrow build's columns fit one bank, so the upper column bits stay 0
    logic unused_column;
    assign store_bank = '0;
    assign unused_column = ^mb_x[MB_COL_W-1:STORE_ADDR_W];
  end
  assign store_addr = STORE_ADDR_W'(mb_x);

  always_ff @(posedge clk) begin
    if (store_read) begin
      store_read_bank <= store_bank;
    end
  end
  assign store_read_data = store_bank_data[store_read_bank];

  // Count the blocks of this MB as its neighbours see them
  always_comb begin
    for (int b = 0; b < 16; b++) begin
      unique case (kind)
        KIND_PCM:  current_luma[b] = PCM_COUNT;
        KIND_SKIP: current_luma[b] = '0;
        KIND_I16:  current_luma[b] = (cbp_luma != '0) ? luma_counts[b] : '0;
        default:   current_luma[b] = cbp_luma[b/4] ? luma_counts[b] : '0;
      endcase
    end
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < 4; b++) begin
        unique case (kind)
          KIND_PCM:  current_chroma[c][b] = PCM_COUNT;
          KIND_SKIP: current_chroma[c][b] = '0;
          default:   current_chroma[c][b] = (cbp_chroma == 2'd2) ? chroma_counts[4*c+b] : '0;
        endcase
      end
    end
  end

  assign store_write_data = {
    current_chroma[1][3],
    current_chroma[1][2],
    current_chroma[0][3],
    current_chroma[0][2],
    current_luma[15],
    current_luma[14],
    current_luma[11],
    current_luma[10]
  };

  // Keep the counts above, and the right column as the next MB's left neighbour
  always_ff @(posedge clk) begin
    if (above_load) begin
      above_luma   <= store_read_data[4*COUNT_W-1:0];
      above_chroma <= store_read_data[STORE_W-1:4*COUNT_W];
    end
    if (store_write) begin
      left_luma <= {current_luma[15], current_luma[13], current_luma[7], current_luma[5]};
      left_chroma <= {
        current_chroma[1][3], current_chroma[1][1], current_chroma[0][3], current_chroma[0][1]
      };
    end
  end

  // Choose the coeff_token table from nC
  function automatic logic [1:0] token_table(logic left_avail, logic [COUNT_W-1:0] left_count,
                                             logic up_avail, logic [COUNT_W-1:0] up_count);
    logic [COUNT_W-1:0] n;
    if (left_avail && up_avail) begin
      n = COUNT_W'(((COUNT_W + 1)'(left_count) + (COUNT_W + 1)'(up_count) + (COUNT_W + 1)'(1)) >> 1);
    end else if (left_avail) begin
      n = left_count;
    end else if (up_avail) begin
      n = up_count;
    end else begin
      n = '0;
    end
    if (n < COUNT_W'(2)) begin
      return 2'd0;
    end else if (n < COUNT_W'(4)) begin
      return 2'd1;
    end else if (n < COUNT_W'(8)) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  // Find the left and upper blocks of the step, inside this MB or in MB A or B
  always_comb begin
    logic [1:0] x;
    logic [1:0] y;
    logic [1:0] x_left;
    logic [1:0] y_up;
    logic [3:0] block;
    logic left_avail;
    logic up_avail;
    logic [COUNT_W-1:0] left_count;
    logic [COUNT_W-1:0] up_count;
    logic component;
    logic [1:0] chroma_block;

    block = (step == STEP_W'(STEP_LUMA_DC)) ? 4'd0 : 4'(step - STEP_W'(1));
    x = {block[2], block[0]};
    y = {block[3], block[1]};
    x_left = x - 2'd1;
    y_up = y - 2'd1;
    component = (step >= STEP_W'(STEP_CHROMA_AC + 4));
    chroma_block = 2'(step - STEP_W'(STEP_CHROMA_AC));

    if (step < STEP_W'(STEP_CB_DC)) begin
      left_avail = (x != '0) || avail_a;
      left_count = (x != '0) ? current_luma[{y[1], x_left[1], y[0], x_left[0]}] : left_luma[y];
      up_avail   = (y != '0) || avail_b;
      up_count   = (y != '0) ? current_luma[{y_up[1], x[1], y_up[0], x[0]}] : above_luma[x];
    end else begin
      left_avail = chroma_block[0] || avail_a;
      left_count = chroma_block[0] ? current_chroma[component][{chroma_block[1], 1'b0}]
          : left_chroma[component][chroma_block[1]];
      up_avail = chroma_block[1] || avail_b;
      up_count = chroma_block[1] ? current_chroma[component][{1'b0, chroma_block[0]}]
          : above_chroma[component][chroma_block[0]];
    end
    table_index = token_table(left_avail, left_count, up_avail, up_count);
  end
endmodule
