// Reference window lookups from motion compensation

interface sqb_enc_win_if;
  import sqb_enc_pkg::*;

  // Request: a run of samples from column x of row y, before clamping to the coded frame
  logic req_valid;
  logic req_chroma;
  logic signed [DIM_W:0] req_x;
  logic signed [DIM_W:0] req_y;

  // WIN_SAMPLES luma samples, or Cb and Cr pairs, WIN_LATENCY cycles after the request
  logic [WIN_SAMPLES*SAMPLE_W-1:0] rsp_data;

  modport mc(output req_valid, output req_chroma, output req_x, output req_y, input rsp_data);
  modport window(input req_valid, input req_chroma, input req_x, input req_y, output rsp_data);
endinterface
