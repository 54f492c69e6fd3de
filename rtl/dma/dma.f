rtl/dma/sqb_dma_rd.sv
rtl/dma/sqb_dma_wr.sv
rtl/dma/sqb_dma.sv
