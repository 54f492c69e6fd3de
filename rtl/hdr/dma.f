rtl/hdr/sqb_hdr_stream.sv
rtl/hdr/sqb_hdr_dma_walk.sv
rtl/hdr/sqb_hdr_dma_rd.sv
rtl/hdr/sqb_hdr_dma_wr.sv
