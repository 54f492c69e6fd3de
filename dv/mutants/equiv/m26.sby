[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top sqb_dma_wr_miter sqb_pkg.sv sqb_dma_wr_if.sv sqb_fifo.sv sqb_dma_wr.sv sqb_dma_wr_mutant.sv sqb_dma_wr_miter.sv
prep -top sqb_dma_wr_miter

[files]
sqb_pkg.sv
sqb_dma_wr_if.sv
sqb_fifo.sv
sqb_dma_wr.sv
sqb_dma_wr_mutant.sv
sqb_dma_wr_miter.sv
