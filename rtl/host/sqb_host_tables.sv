// Opcode and threshold tables

module sqb_host_tables
  import sqb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Core read ports
    input logic opc_req,
    input logic [OPC_AW-1:0] opc_addr,
    output logic opc_rvalid,
    output logic [OPC_BITS-1:0] opc_rdata,
    input logic thr_req,
    input logic [THR_AW-1:0] thr_addr,
    output logic thr_rvalid,
    output logic [THR_BITS-1:0] thr_rdata,

    // Host window access
    input logic host_start,
    input logic host_write,
    input logic host_select_thr,
    input logic [THR_AW-1:0] host_entry,
    input logic [1:0] host_word,
    input logic [WORD_BITS-1:0] host_wdata,
    output logic host_done,
    output logic [WORD_BITS-1:0] host_rdata
);
  localparam int unsigned OPC_WORDS = OPC_BITS / WORD_BITS;

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_READ,
    TBL_CAPTURE,
    TBL_WRITE
  } table_state_e;

  table_state_e state;
  logic access_write;
  logic access_thr;
  logic [THR_AW-1:0] access_entry;
  logic [1:0] access_word;
  logic [WORD_BITS-1:0] access_wdata;
  logic [OPC_BITS-1:0] merge_data;

  logic opc_core_q;
  logic [OPC_AW-1:0] opc_addr_q;
  logic opc_core_qq;
  logic thr_core_q;
  logic [THR_AW-1:0] thr_addr_q;
  logic thr_core_qq;

  logic port_free;
  logic host_read_go;
  logic host_write_go;

  logic opc_enable;
  logic opc_write;
  logic [OPC_AW-1:0] opc_ram_addr;
  logic [OPC_BITS-1:0] opc_ram_rdata;
  logic thr_enable;
  logic thr_write;
  logic [THR_AW-1:0] thr_ram_addr;
  logic [THR_BITS-1:0] thr_ram_rdata;
  logic [OPC_BITS-1:0] opc_merged;

  // Register core requests so the macro address comes from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opc_core_q  <= 1'b0;
      opc_core_qq <= 1'b0;
      thr_core_q  <= 1'b0;
      thr_core_qq <= 1'b0;
    end else begin
      opc_core_q  <= opc_req;
      opc_core_qq <= opc_core_q;
      thr_core_q  <= thr_req;
      thr_core_qq <= thr_core_q;
    end
  end

  always_ff @(posedge clk) begin
    if (opc_req) begin
      opc_addr_q <= opc_addr;
    end
    if (thr_req) begin
      thr_addr_q <= thr_addr;
    end
  end

  assign opc_rvalid = opc_core_qq;
  assign opc_rdata = opc_ram_rdata;
  assign thr_rvalid = thr_core_qq;
  assign thr_rdata = thr_ram_rdata;

  // Host gets the port only in cycles the core leaves free
  assign port_free = access_thr ? !thr_core_q : !opc_core_q;
  assign host_read_go = (state == TBL_READ) && port_free;
  assign host_write_go = (state == TBL_WRITE) && port_free;

  // Merge one word into the captured entry
  always_comb begin
    opc_merged = opc_ram_rdata;
    for (int w = 0; w < OPC_WORDS; w++) begin
      if (access_word == 2'(w)) begin
        opc_merged[w*WORD_BITS+:WORD_BITS] = access_wdata;
      end
    end
  end

  // Sequence host accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TBL_IDLE;
      host_done <= 1'b0;
    end else begin
      host_done <= 1'b0;
      case (state)
        TBL_IDLE: begin
          if (host_start) begin
            state <= (host_write && host_select_thr) ? TBL_WRITE : TBL_READ;
          end
        end
        TBL_READ: begin
          if (port_free) begin
            state <= TBL_CAPTURE;
          end
        end
        TBL_CAPTURE: begin
          if (access_write) begin
            state <= TBL_WRITE;
          end else begin
            state <= TBL_IDLE;
            host_done <= 1'b1;
          end
        end
        TBL_WRITE: begin
          if (port_free) begin
            state <= TBL_IDLE;
            host_done <= 1'b1;
          end
        end
        default: state <= TBL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == TBL_IDLE && host_start) begin
      access_write <= host_write;
      access_thr   <= host_select_thr;
      access_entry <= host_entry;
      access_word  <= host_word;
      access_wdata <= host_wdata;
    end
    if (state == TBL_CAPTURE) begin
      merge_data <= opc_merged;
      if (access_thr) begin
        host_rdata <= WORD_BITS'(thr_ram_rdata);
      end else begin
        host_rdata <= opc_ram_rdata[access_word*WORD_BITS+:WORD_BITS];
      end
    end
  end

  // Opcode table port
  assign opc_enable = opc_core_q || (!access_thr && (host_read_go || host_write_go));
  assign opc_write = !opc_core_q && !access_thr && host_write_go;
  assign opc_ram_addr = opc_core_q ? opc_addr_q : OPC_AW'(access_entry);

  sqb_ram_1p #(
      .DEPTH(OPC_ENTRIES),
      .WIDTH(OPC_BITS)
  ) u_opc_ram (
      .clk   (clk),
      .enable(opc_enable),
      .write (opc_write),
      .addr  (opc_ram_addr),
      .wdata (merge_data),
      .rdata (opc_ram_rdata)
  );

  // Threshold table port
  assign thr_enable = thr_core_q || (access_thr && (host_read_go || host_write_go));
  assign thr_write = !thr_core_q && access_thr && host_write_go;
  assign thr_ram_addr = thr_core_q ? thr_addr_q : access_entry;

  sqb_ram_1p #(
      .DEPTH(THR_ENTRIES),
      .WIDTH(THR_BITS)
  ) u_thr_ram (
      .clk   (clk),
      .enable(thr_enable),
      .write (thr_write),
      .addr  (thr_ram_addr),
      .wdata (THR_BITS'(access_wdata)),
      .rdata (thr_ram_rdata)
  );
endmodule
