rtl/enc/sqb_enc_dma_rd.sv
rtl/enc/sqb_enc_dma_wr.sv
rtl/enc/sqb_enc_srcbuf.sv
rtl/enc/sqb_enc_side.sv
