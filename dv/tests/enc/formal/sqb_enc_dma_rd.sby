[tasks]
reads
cover

[options]
reads: mode prove
reads: depth 4
cover: mode cover
cover: depth 40

[engines]
reads: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_enc_dma_rd_formal sqb_enc_pkg.sv sqb_fifo.sv sqb_enc_frame_if.sv sqb_enc_rdreq_if.sv sqb_enc_err_if.sv sqb_enc_dma_rd.sv sqb_enc_dma_rd_formal.sv
prep -top sqb_enc_dma_rd_formal
setundef -undriven -anyseq

[files]
../../../../rtl/enc/sqb_enc_pkg.sv
../../../../rtl/common/sqb_fifo.sv
../../../../rtl/enc/sqb_enc_frame_if.sv
../../../../rtl/enc/sqb_enc_rdreq_if.sv
../../../../rtl/enc/sqb_enc_err_if.sv
../../../../rtl/enc/sqb_enc_dma_rd.sv
sqb_enc_dma_rd_formal.sv
