// HDR curve banks

module sqb_hdr_curves
  import sqb_hdr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access and the running frame's bank
    sqb_hdr_table_if.curves table_bus,
    sqb_hdr_cfg_if.unit cfg,

    // Curves of the running frame
    sqb_hdr_curve_if.curves curve
);
  localparam int unsigned BANK_BIT = 13;
  localparam int unsigned WORD_W = 10;
  localparam int unsigned KNOT_W = $clog2(TONE_KNOTS);
  localparam int unsigned MERGE_KNOT_W = $clog2(MERGE_KNOTS);
  localparam int unsigned SIGMA_KNOT_W = $clog2(SIGMA_KNOTS);
  localparam int unsigned MOTION_KNOT_W = $clog2(MOTION_KNOTS);
  localparam logic [WORD_W-1:0] TONE_WORD = 10'h040;
  localparam logic [WORD_W-1:0] SIGMA_WORD = 10'h0C0;
  localparam int unsigned INV_SIGMA_LSB = 16;

  typedef enum logic [2:0] {
    CURVE_WEIGHT,
    CURVE_GHOST,
    CURVE_TONE,
    CURVE_SIGMA,
    CURVE_MOTION
  } curve_e;

  // Knot storage, undefined until written
  logic [CURVE_BANKS-1:0][MERGE_KNOTS-1:0][WEIGHT_W-1:0] weight;
  logic [CURVE_BANKS-1:0][MERGE_KNOTS-1:0][GHOST_W-1:0] ghost;
  logic [CURVE_BANKS-1:0][TONE_KNOTS-1:0][TONE_W-1:0] tone;
  logic [CURVE_BANKS-1:0][SIGMA_KNOTS-1:0][SIGMA_W-1:0] sigma;
  logic [CURVE_BANKS-1:0][SIGMA_KNOTS-1:0][INV_SIGMA_W-1:0] inv_sigma;
  logic [CURVE_BANKS-1:0][MOTION_KNOTS-1:0][ALPHA_W-1:0] motion;

  // Decoded request
  logic [WORD_W-1:0] word;
  curve_e decoded_curve;
  logic [KNOT_W-1:0] decoded_knot;
  logic request_valid;
  logic request_write;
  logic request_bank;
  curve_e request_curve;
  logic [KNOT_W-1:0] request_knot;
  logic [AXIL_DW-1:0] request_data;
  logic [WEIGHT_W-1:0] weight_value;
  logic [ALPHA_W-1:0] motion_value;

  // Read pipeline
  logic read_valid;
  curve_e read_curve;
  logic [WEIGHT_W-1:0] read_weight;
  logic [GHOST_W-1:0] read_ghost;
  logic [TONE_W-1:0] read_tone;
  logic [SIGMA_W-1:0] read_sigma;
  logic [INV_SIGMA_W-1:0] read_inv_sigma;
  logic [ALPHA_W-1:0] read_motion;
  logic [AXIL_DW-1:0] read_word;

  logic unused_bits;

  // Find the curve and knot of an offset. Only listed offsets come from the register block.
  assign word = table_bus.req_addr[BANK_BIT-2:2];

  always_comb begin
    case (word[WORD_W-1:5])
      5'd0: begin
        decoded_curve = CURVE_WEIGHT;
        decoded_knot  = KNOT_W'(word[4:0]);
      end
      5'd1: begin
        decoded_curve = CURVE_GHOST;
        decoded_knot  = KNOT_W'(word[4:0]);
      end
      5'd2, 5'd3, 5'd4: begin
        decoded_curve = CURVE_TONE;
        decoded_knot  = KNOT_W'(word - TONE_WORD);
      end
      5'd6, 5'd7: begin
        decoded_curve = CURVE_SIGMA;
        decoded_knot  = KNOT_W'(word - SIGMA_WORD);
      end
      default: begin
        decoded_curve = CURVE_MOTION;
        decoded_knot  = KNOT_W'(word[4:0]);
      end
    endcase
  end

  // Register the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
    end else begin
      request_valid <= table_bus.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_bus.req_valid) begin
      request_write <= table_bus.req_write;
      request_bank  <= table_bus.req_addr[BANK_BIT];
      request_curve <= decoded_curve;
      request_knot  <= decoded_knot;
      request_data  <= table_bus.req_wdata;
    end
  end

  // Drop the bits between the sigma and inverse sigma fields
  assign unused_bits = ^request_data[INV_SIGMA_LSB-1:SIGMA_W];

  // Clamp weights to 1.0 and blend factors to 64
  assign weight_value = (request_data[WEIGHT_W-1:0] > WEIGHT_W'(WEIGHT_ONE)) ?
      WEIGHT_W'(WEIGHT_ONE) : request_data[WEIGHT_W-1:0];
  assign motion_value = (request_data[ALPHA_W-1:0] > ALPHA_W'(ALPHA_ONE)) ?
      ALPHA_W'(ALPHA_ONE) : request_data[ALPHA_W-1:0];

  // Write one knot
  always_ff @(posedge clk) begin
    if (request_valid && request_write) begin
      case (request_curve)
        CURVE_WEIGHT: weight[request_bank][request_knot[MERGE_KNOT_W-1:0]] <= weight_value;
        CURVE_GHOST:
        ghost[request_bank][request_knot[MERGE_KNOT_W-1:0]] <= request_data[GHOST_W-1:0];
        CURVE_TONE: tone[request_bank][request_knot] <= request_data[TONE_W-1:0];
        CURVE_SIGMA: begin
          sigma[request_bank][request_knot[SIGMA_KNOT_W-1:0]] <= request_data[SIGMA_W-1:0];
          inv_sigma[request_bank][request_knot[SIGMA_KNOT_W-1:0]] <=
              request_data[INV_SIGMA_LSB+:INV_SIGMA_W];
        end
        CURVE_MOTION: motion[request_bank][request_knot[MOTION_KNOT_W-1:0]] <= motion_value;
        default: ;
      endcase
    end
  end

  // Select the knot of every curve, then the curve
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= request_valid && !request_write;
    end
  end

  // Read 0 past the last knot of a curve rather than an undefined value. Knots are matched one by
  // one, because an index past the array end is an x in the equivalence reference even where a
  // range check masks it.
  always_ff @(posedge clk) begin
    if (request_valid && !request_write) begin
      read_curve <= request_curve;
      read_weight <= '0;
      read_ghost <= '0;
      read_tone <= '0;
      read_sigma <= '0;
      read_inv_sigma <= '0;
      read_motion <= '0;
      for (int unsigned knot = 0; knot < TONE_KNOTS; knot++) begin
        if (request_knot == KNOT_W'(knot)) begin
          read_tone <= tone[request_bank][knot];
          if (knot < MERGE_KNOTS) begin
            read_weight <= weight[request_bank][knot];
            read_ghost  <= ghost[request_bank][knot];
          end
          if (knot < SIGMA_KNOTS) begin
            read_sigma <= sigma[request_bank][knot];
            read_inv_sigma <= inv_sigma[request_bank][knot];
          end
          if (knot < MOTION_KNOTS) begin
            read_motion <= motion[request_bank][knot];
          end
        end
      end
    end
  end

  always_comb begin
    read_word = '0;
    case (read_curve)
      CURVE_WEIGHT: read_word[WEIGHT_W-1:0] = read_weight;
      CURVE_GHOST: read_word[GHOST_W-1:0] = read_ghost;
      CURVE_TONE: read_word[TONE_W-1:0] = read_tone;
      CURVE_SIGMA: begin
        read_word[SIGMA_W-1:0] = read_sigma;
        read_word[INV_SIGMA_LSB+:INV_SIGMA_W] = read_inv_sigma;
      end
      CURVE_MOTION: read_word[ALPHA_W-1:0] = read_motion;
      default: read_word = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_bus.rsp_valid <= 1'b0;
    end else begin
      table_bus.rsp_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      table_bus.rsp_rdata <= read_word;
    end
  end

  // Curves of the bank that the running frame names
  assign curve.weight = weight[cfg.frame.bank];
  assign curve.ghost = ghost[cfg.frame.bank];
  assign curve.tone = tone[cfg.frame.bank];
  assign curve.sigma = sigma[cfg.frame.bank];
  assign curve.inv_sigma = inv_sigma[cfg.frame.bank];
  assign curve.motion = motion[cfg.frame.bank];
endmodule
