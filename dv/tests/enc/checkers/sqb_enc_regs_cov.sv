// Encoder register port cover points

module sqb_enc_regs_cov
  import sqb_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pushes and the queue
    input logic push_request,
    input push_reason_e push_reason,
    input logic push_accept,
    input logic take,
    input logic [1:0] level,
    input logic [1:0] depth,

    // Responses and interrupt
    input logic write_response,
    input logic [1:0] write_resp,
    input logic read_response,
    input logic [1:0] read_resp,
    input logic irq,

    // Mode decision results
    input logic mb_valid,
    input mb_kind_e mb_kind,
    input logic dropped
);
  logic refused;

  assign refused = push_request && !push_accept;

  // Pushes taken and refused for each reason
  c_push_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) push_accept);
  c_push_full :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_FULL);
  c_push_width :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_WIDTH);
  c_push_height :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_HEIGHT);
  c_push_type :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_TYPE);
  c_push_qp :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_QP);
  c_push_frame_num :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_FRAME_NUM);
  c_push_align :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_ALIGN);
  c_push_stride :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_STRIDE);
  c_push_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_OVERLAP);
  c_push_out_size :
  cover property (@(posedge clk) disable iff (!rst_n) refused && push_reason == PUSH_OUT_SIZE);

  // Queue
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) level == depth);
  c_push_with_take :
  cover property (@(posedge clk) disable iff (!rst_n) push_accept && take);

  // Refused accesses and the interrupt
  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) write_response && write_resp == RESP_SLVERR);
  c_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) read_response && read_resp == RESP_SLVERR);
  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // Macroblock kinds as counted, and dropped vectors
  c_count_i4x4 :
  cover property (@(posedge clk) disable iff (!rst_n) mb_valid && mb_kind == KIND_I4X4);
  c_count_i16 :
  cover property (@(posedge clk) disable iff (!rst_n) mb_valid && mb_kind == KIND_I16);
  c_count_pcm :
  cover property (@(posedge clk) disable iff (!rst_n) mb_valid && mb_kind == KIND_PCM);
  c_count_inter :
  cover property (@(posedge clk) disable iff (!rst_n) mb_valid && mb_kind == KIND_INTER);
  c_count_skip :
  cover property (@(posedge clk) disable iff (!rst_n) mb_valid && mb_kind == KIND_SKIP);
  c_vector_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) dropped);
endmodule
