# Bounded at 17 cycles, because the unbounded run did not finish in 10 minutes
[tasks]
bursts_bmc
cover

[options]
bursts_bmc: mode bmc
bursts_bmc: depth 17
cover: mode cover
cover: depth 24

[engines]
bursts_bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_enc_dma_wr_formal sqb_enc_pkg.sv sqb_fifo.sv sqb_ram_2p_free.sv sqb_enc_frame_if.sv sqb_enc_rec_if.sv sqb_enc_out_if.sv sqb_enc_err_if.sv sqb_enc_dma_wr.sv sqb_enc_dma_wr_formal.sv
prep -top sqb_enc_dma_wr_formal
setundef -undriven -anyseq

[files]
../../../../rtl/enc/sqb_enc_pkg.sv
../../../../rtl/common/sqb_fifo.sv
sqb_ram_2p_free.sv
../../../../rtl/enc/sqb_enc_frame_if.sv
../../../../rtl/enc/sqb_enc_rec_if.sv
../../../../rtl/enc/sqb_enc_out_if.sv
../../../../rtl/enc/sqb_enc_err_if.sv
../../../../rtl/enc/sqb_enc_dma_wr.sv
sqb_enc_dma_wr_formal.sv
