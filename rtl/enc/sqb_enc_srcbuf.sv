// Encoder source buffer and its fetch

module sqb_enc_srcbuf
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sqb_enc_frame_if.unit  frame,
    sqb_enc_fetch_if.fetch fetch,
    sqb_enc_rdreq_if.fetch rd,
    sqb_enc_src_if.buffer  src
);
  localparam int unsigned LUMA_ROWS = 16;
  localparam int unsigned CHROMA_ROWS = 8;
  localparam int unsigned GROUP_ROWS = LUMA_ROWS + CHROMA_ROWS;
  localparam int unsigned SLOT_DEPTH = LUMA_ROWS * GROUP_MBS;
  localparam int unsigned CHROMA_DEPTH = 2 * CHROMA_ROWS * GROUP_MBS;
  localparam int unsigned SEQ_W = MB_ADDR_W;
  localparam int unsigned GROUP_W = MB_COL_W - 2;

  // Frame geometry
  logic [MB_COL_W:0] mb_cols;
  logic [MB_ROW_W:0] mb_rows;
  logic [GROUP_W:0] groups;

  // Group being requested
  logic issue_active;
  logic [SEQ_W-1:0] issue_seq;
  logic [GROUP_W-1:0] issue_gx;
  logic [MB_ROW_W-1:0] issue_my;
  logic [4:0] issue_row;
  logic [2:0] issue_beats;
  logic [AXI_AW-1:0] row_luma;
  logic [AXI_AW-1:0] row_chroma;
  logic [AXI_AW-1:0] luma_addr;
  logic [AXI_AW-1:0] chroma_addr;
  logic [DIM_W:0] luma_left;
  logic [DIM_W:0] chroma_left;
  logic slot_free;
  logic last_group;
  logic request_done;

  // Group landing
  logic [SEQ_W-1:0] land_seq;
  logic [4:0] land_row;
  logic [1:0] land_col;

  // Groups used by mode decision
  logic [SEQ_W-1:0] take_seq;
  logic [SEQ_W-1:0] retired_seq;
  logic current_slot;
  logic [1:0] current_col;
  logic group_end;
  logic [1:0] retire_end;
  logic [1:0] in_flight;

  // Buffer ports
  logic luma_write;
  logic chroma_write;
  logic [$clog2(SLOT_DEPTH)-1:0] luma_waddr;
  logic [$clog2(CHROMA_DEPTH)-1:0] chroma_waddr;
  logic [$clog2(SLOT_DEPTH)-1:0] luma_raddr;
  logic [$clog2(CHROMA_DEPTH)-1:0] chroma_raddr;
  logic [1:0][AXI_DW-1:0] luma_rdata;
  logic [AXI_DW-1:0] chroma_rdata;
  logic read_chroma_q;
  logic read_slot_q;
  logic [1:0] luma_read;

  assign mb_cols = (MB_COL_W + 1)'(frame.cfg.width >> 4);
  assign mb_rows = (MB_ROW_W + 1)'((frame.cfg.height + DIM_W'(15)) >> 4);
  assign groups = (GROUP_W + 1)'((mb_cols + (MB_COL_W + 1)'(3)) >> 2);

  // Request one row of the group a burst, luma rows first; rows past the height repeat the last
  assign last_group = ((GROUP_W + 1)'(issue_gx) == groups - (GROUP_W + 1)'(1));
  assign slot_free = (issue_seq - retired_seq) < SEQ_W'(2);
  assign rd.req_valid = issue_active && slot_free && !frame.stop;
  assign rd.req_addr = (issue_row < 5'(LUMA_ROWS)) ? luma_addr : chroma_addr;
  assign rd.req_beats = BURST_W'(issue_beats);
  assign request_done = rd.req_valid && rd.req_ready && (issue_row == 5'(GROUP_ROWS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_seq <= '0;
      issue_gx <= '0;
      issue_my <= '0;
      issue_row <= '0;
      issue_beats <= '0;
      row_luma <= '0;
      row_chroma <= '0;
      luma_addr <= '0;
      chroma_addr <= '0;
      luma_left <= '0;
      chroma_left <= '0;
    end else if (frame.start) begin
      issue_active <= 1'b1;
      issue_seq <= '0;
      issue_gx <= '0;
      issue_my <= '0;
      issue_row <= '0;
      issue_beats <= ((frame.cfg.width >> 4) < DIM_W'(GROUP_MBS)) ?
          3'(frame.cfg.width >> 4) : 3'(GROUP_MBS);
      row_luma <= frame.cfg.src_luma;
      row_chroma <= frame.cfg.src_chroma;
      luma_addr <= frame.cfg.src_luma;
      chroma_addr <= frame.cfg.src_chroma;
      luma_left <= (DIM_W + 1)'(frame.cfg.height);
      chroma_left <= (DIM_W + 1)'(frame.cfg.height >> 1);
    end else if (rd.req_valid && rd.req_ready) begin
      issue_row <= issue_row + 5'd1;
      if (issue_row < 5'(LUMA_ROWS) && (DIM_W + 1)'(issue_row) + (DIM_W + 1)'(1) < luma_left) begin
        luma_addr <= luma_addr + frame.cfg.src_stride;
      end
      if (issue_row >= 5'(LUMA_ROWS) &&
          (DIM_W + 1)'(issue_row - 5'(LUMA_ROWS)) + (DIM_W + 1)'(1) < chroma_left) begin
        chroma_addr <= chroma_addr + frame.cfg.src_stride;
      end

      // Next group of the row, or the first group of the next row
      if (request_done) begin
        issue_row <= '0;
        issue_seq <= issue_seq + SEQ_W'(1);
        if (last_group) begin
          issue_gx <= '0;
          issue_my <= issue_my + MB_ROW_W'(1);
          issue_active <= ((MB_ROW_W + 1)'(issue_my) + (MB_ROW_W + 1)'(1) < mb_rows);
          row_luma <= row_luma + (frame.cfg.src_stride << 4);
          row_chroma <= row_chroma + (frame.cfg.src_stride << 3);
          luma_addr <= row_luma + (frame.cfg.src_stride << 4);
          chroma_addr <= row_chroma + (frame.cfg.src_stride << 3);
          luma_left <= luma_left - (DIM_W + 1)'(LUMA_ROWS);
          chroma_left <= chroma_left - (DIM_W + 1)'(CHROMA_ROWS);
          issue_beats <= (mb_cols < (MB_COL_W + 1)'(GROUP_MBS)) ? 3'(mb_cols) : 3'(GROUP_MBS);
        end else begin
          issue_gx <= issue_gx + GROUP_W'(1);
          luma_addr <= row_luma + AXI_AW'({issue_gx + GROUP_W'(1), 6'd0});
          chroma_addr <= row_chroma + AXI_AW'({issue_gx + GROUP_W'(1), 6'd0});
          issue_beats <= (mb_cols - (MB_COL_W + 1)'({issue_gx + GROUP_W'(1), 2'd0}) <
              (MB_COL_W + 1)'(GROUP_MBS)) ?
              3'(mb_cols - (MB_COL_W + 1)'({issue_gx + GROUP_W'(1), 2'd0})) : 3'(GROUP_MBS);
        end
      end
    end else if (frame.stop) begin
      issue_active <= 1'b0;
    end
  end

  // Land beats in request order: luma rows, then chroma rows, one beat a column
  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      land_seq <= '0;
      land_row <= '0;
      land_col <= '0;
    end else if (rd.rsp_valid) begin
      land_col <= land_col + 2'd1;
      if (rd.rsp_last) begin
        land_col <= '0;
        land_row <= (land_row == 5'(GROUP_ROWS - 1)) ? 5'd0 : land_row + 5'd1;
        if (land_row == 5'(GROUP_ROWS - 1)) begin
          land_seq <= land_seq + SEQ_W'(1);
        end
      end
    end
  end

  assign luma_write = rd.rsp_valid && (land_row < 5'(LUMA_ROWS));
  assign chroma_write = rd.rsp_valid && (land_row >= 5'(LUMA_ROWS));
  assign luma_waddr = {land_row[3:0], land_col};
  assign chroma_waddr = {land_seq[0], land_row[2:0], land_col};

  // Group order of the macroblocks that mode decision takes and retires
  assign group_end = (fetch.pos.mx[1:0] == 2'd3) ||
      ((MB_COL_W + 1)'(fetch.pos.mx) == mb_cols - (MB_COL_W + 1)'(1));

  always_ff @(posedge clk) begin
    if (!rst_n || frame.start) begin
      take_seq <= '0;
      retired_seq <= '0;
      current_slot <= 1'b0;
      current_col <= '0;
      retire_end <= '0;
      in_flight <= '0;
    end else begin
      if (fetch.take) begin
        current_slot <= take_seq[0];
        current_col  <= fetch.pos.mx[1:0];
        if (group_end) begin
          take_seq <= take_seq + SEQ_W'(1);
        end
      end

      // Note which macroblocks in stage 2 end their group, oldest first
      case ({
        fetch.take, fetch.retire
      })
        2'b10: begin
          retire_end[in_flight[0]] <= group_end;
          in_flight <= {in_flight[0], 1'b1};
        end
        2'b01: begin
          retire_end <= {1'b0, retire_end[1]};
          in_flight  <= {1'b0, in_flight[1]};
        end
        2'b11: begin
          if (in_flight[1]) begin
            retire_end <= {group_end, retire_end[1]};
          end else begin
            retire_end <= {1'b0, group_end};
          end
        end
        default: ;
      endcase
      if (fetch.retire && retire_end[0]) begin
        retired_seq <= retired_seq + SEQ_W'(1);
      end
    end
  end

  assign fetch.present = (land_seq != take_seq);

  // Read the current macroblock: RAM to register, then the slot select to the output register
  assign luma_read[0] = src.rd_valid && !src.rd_chroma && !current_slot;
  assign luma_read[1] = src.rd_valid && !src.rd_chroma && current_slot;
  assign luma_raddr = {src.rd_row, current_col};
  assign chroma_raddr = {current_slot, src.rd_row[2:0], current_col};

  for (genvar slot = 0; slot < 2; slot++) begin : g_luma
    sqb_ram_2p #(
        .DEPTH(SLOT_DEPTH),
        .WIDTH(AXI_DW)
    ) u_luma (
        .clk       (clk),
        .write     (luma_write && (land_seq[0] == 1'(slot))),
        .write_addr(luma_waddr),
        .write_data(rd.rsp_data),
        .read      (luma_read[slot]),
        .read_addr (luma_raddr),
        .read_data (luma_rdata[slot])
    );
  end

  sqb_ram_2p #(
      .DEPTH(CHROMA_DEPTH),
      .WIDTH(AXI_DW)
  ) u_chroma (
      .clk       (clk),
      .write     (chroma_write),
      .write_addr(chroma_waddr),
      .write_data(rd.rsp_data),
      .read      (src.rd_valid && src.rd_chroma),
      .read_addr (chroma_raddr),
      .read_data (chroma_rdata)
  );

  always_ff @(posedge clk) begin
    read_chroma_q <= src.rd_chroma;
    read_slot_q   <= current_slot;
    if (read_chroma_q) begin
      src.rd_data <= chroma_rdata;
    end else begin
      src.rd_data <= luma_rdata[read_slot_q];
    end
  end
endmodule
