// Intra 4x4 block predictor

module sqb_enc_intra_i4
  import sqb_enc_pkg::*;
(
    input logic clk,

    // Neighbour samples: top row with top-right (8), left column (4), top-left
    input logic [7:0][SAMPLE_W-1:0] top,
    input logic [3:0][SAMPLE_W-1:0] left,
    input logic [SAMPLE_W-1:0] corner,
    input logic top_avail,
    input logic top_right_avail,
    input logic left_avail,
    input logic corner_avail,
    input logic [3:0] mode,

    // Block in raster order and whether the mode could be used, one cycle later
    output logic [15:0][SAMPLE_W-1:0] pred,
    output logic avail
);
  localparam int unsigned SUM_W = SAMPLE_W + 3;

  logic [7:0][SAMPLE_W-1:0] above;
  logic [15:0][SAMPLE_W-1:0] block;
  logic mode_avail;

  // Three-tap and two-tap filters of the standard
  function automatic logic [SAMPLE_W-1:0] tap3(
      logic [SAMPLE_W-1:0] first, logic [SAMPLE_W-1:0] middle, logic [SAMPLE_W-1:0] last);
    return SAMPLE_W'((SUM_W'(first) + (SUM_W'(middle) << 1) + SUM_W'(last) + SUM_W'(2)) >> 2);
  endfunction

  function automatic logic [SAMPLE_W-1:0] tap2(logic [SAMPLE_W-1:0] first,
                                               logic [SAMPLE_W-1:0] last);
    return SAMPLE_W'((SUM_W'(first) + SUM_W'(last) + SUM_W'(1)) >> 1);
  endfunction

  // Substitute the last top sample for an unavailable top-right
  always_comb begin
    above = top;
    if (!top_right_avail) begin
      for (int index = 4; index < 8; index++) begin
        above[index] = top[3];
      end
    end
  end

  // Every mode from the same neighbours; p(x, -1) is above[x], p(-1, y) is left[y]
  always_comb begin
    logic [SUM_W+1:0] dc_sum;
    logic signed [3:0] zvr;
    logic signed [3:0] zhd;
    logic [3:0] zhu;
    block = '0;
    mode_avail = 1'b0;
    dc_sum = '0;
    zvr = '0;
    zhd = '0;
    zhu = '0;
    case (mode)
      4'd0: begin
        mode_avail = top_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            block[4*y+x] = above[x];
          end
        end
      end
      4'd1: begin
        mode_avail = left_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            block[4*y+x] = left[y];
          end
        end
      end
      4'd2: begin
        mode_avail = 1'b1;
        dc_sum = '0;
        if (top_avail && left_avail) begin
          for (int index = 0; index < 4; index++) begin
            dc_sum = dc_sum + (SUM_W + 2)'(above[index]) + (SUM_W + 2)'(left[index]);
          end
          dc_sum = (dc_sum + (SUM_W + 2)'(4)) >> 3;
        end else if (left_avail) begin
          for (int index = 0; index < 4; index++) begin
            dc_sum = dc_sum + (SUM_W + 2)'(left[index]);
          end
          dc_sum = (dc_sum + (SUM_W + 2)'(2)) >> 2;
        end else if (top_avail) begin
          for (int index = 0; index < 4; index++) begin
            dc_sum = dc_sum + (SUM_W + 2)'(above[index]);
          end
          dc_sum = (dc_sum + (SUM_W + 2)'(2)) >> 2;
        end else begin
          dc_sum = (SUM_W + 2)'(128);
        end
        for (int index = 0; index < 16; index++) begin
          block[index] = SAMPLE_W'(dc_sum);
        end
      end
      4'd3: begin
        mode_avail = top_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            if (x == 3 && y == 3) begin
              block[4*y+x] = tap3(above[6], above[7], above[7]);
            end else begin
              block[4*y+x] = tap3(above[x+y], above[x+y+1], above[x+y+2]);
            end
          end
        end
      end
      4'd4: begin
        mode_avail = top_avail && left_avail && corner_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            if (x > y) begin
              block[4*y+x] = tap3((x - y == 1) ? corner : above[x-y-2], above[x-y-1], above[x-y]);
            end else if (x < y) begin
              block[4*y+x] = tap3((y - x == 1) ? corner : left[y-x-2], left[y-x-1], left[y-x]);
            end else begin
              block[4*y+x] = tap3(above[0], corner, left[0]);
            end
          end
        end
      end
      4'd5: begin
        mode_avail = top_avail && left_avail && corner_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            zvr = 4'(2 * x - y);
            if (zvr >= 0 && zvr[0] == 1'b0) begin
              block[4*y+x] =
                  tap2((x - (y >> 1) == 0) ? corner : above[x-(y>>1)-1], above[x-(y>>1)]);
            end else if (zvr >= 0) begin
              block[4*y+x] = tap3(
                (x - (y >> 1) == 1) ? corner : above[x-(y>>1)-2],
                (x - (y >> 1) == 0) ? corner : above[x-(y>>1)-1],
                above[x-(y>>1)]
              );
            end else if (zvr == -1) begin
              block[4*y+x] = tap3(left[0], corner, above[0]);
            end else begin
              block[4*y+x] = tap3(left[y-1], left[y-2], (y == 2) ? corner : left[y-3]);
            end
          end
        end
      end
      4'd6: begin
        mode_avail = top_avail && left_avail && corner_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            zhd = 4'(2 * y - x);
            if (zhd >= 0 && zhd[0] == 1'b0) begin
              block[4*y+x] = tap2((y - (x >> 1) == 0) ? corner : left[y-(x>>1)-1], left[y-(x>>1)]);
            end else if (zhd >= 0) begin
              block[4*y+x] = tap3(
                (y - (x >> 1) == 1) ? corner : left[y-(x>>1)-2],
                (y - (x >> 1) == 0) ? corner : left[y-(x>>1)-1],
                left[y-(x>>1)]
              );
            end else if (zhd == -1) begin
              block[4*y+x] = tap3(left[0], corner, above[0]);
            end else begin
              block[4*y+x] = tap3(above[x-1], above[x-2], (x == 2) ? corner : above[x-3]);
            end
          end
        end
      end
      4'd7: begin
        mode_avail = top_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            if (y == 0 || y == 2) begin
              block[4*y+x] = tap2(above[x+(y>>1)], above[x+(y>>1)+1]);
            end else begin
              block[4*y+x] = tap3(above[x+(y>>1)], above[x+(y>>1)+1], above[x+(y>>1)+2]);
            end
          end
        end
      end
      4'd8: begin
        mode_avail = left_avail;
        for (int y = 0; y < 4; y++) begin
          for (int x = 0; x < 4; x++) begin
            zhu = 4'(x + 2 * y);
            if (zhu < 4'd5 && zhu[0] == 1'b0) begin
              block[4*y+x] = tap2(left[y+(x>>1)], left[y+(x>>1)+1]);
            end else if (zhu < 4'd5) begin
              block[4*y+x] = tap3(left[y+(x>>1)], left[y+(x>>1)+1], left[y+(x>>1)+2]);
            end else if (zhu == 4'd5) begin
              block[4*y+x] = tap3(left[2], left[3], left[3]);
            end else begin
              block[4*y+x] = left[3];
            end
          end
        end
      end
      default: mode_avail = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    pred  <= block;
    avail <= mode_avail;
  end
endmodule
