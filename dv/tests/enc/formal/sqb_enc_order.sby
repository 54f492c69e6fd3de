# Bounded at 20 cycles, which reaches torn-down frames but not a frame that completes
[tasks]
order_bmc
cover

[options]
order_bmc: mode bmc
order_bmc: depth 20
cover: mode cover
cover: depth 40

[engines]
order_bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_enc_order_formal sqb_enc_pkg.sv sqb_fifo.sv sqb_ram_2p_free.sv sqb_enc_queue_if.sv sqb_enc_ctl_if.sv sqb_enc_frame_if.sv sqb_enc_mb_if.sv sqb_enc_fetch_if.sv sqb_enc_coef_if.sv sqb_enc_out_if.sv sqb_enc_err_if.sv sqb_enc_rdreq_if.sv sqb_enc_rec_if.sv sqb_enc_ctrl.sv sqb_enc_dma_rd.sv sqb_enc_dma_wr.sv sqb_enc_order_formal.sv
prep -top sqb_enc_order_formal
setundef -undriven -anyseq

[files]
../../../../rtl/enc/sqb_enc_pkg.sv
../../../../rtl/common/sqb_fifo.sv
sqb_ram_2p_free.sv
../../../../rtl/enc/sqb_enc_queue_if.sv
../../../../rtl/enc/sqb_enc_ctl_if.sv
../../../../rtl/enc/sqb_enc_frame_if.sv
../../../../rtl/enc/sqb_enc_mb_if.sv
../../../../rtl/enc/sqb_enc_fetch_if.sv
../../../../rtl/enc/sqb_enc_coef_if.sv
../../../../rtl/enc/sqb_enc_out_if.sv
../../../../rtl/enc/sqb_enc_err_if.sv
../../../../rtl/enc/sqb_enc_rdreq_if.sv
../../../../rtl/enc/sqb_enc_rec_if.sv
../../../../rtl/enc/sqb_enc_ctrl.sv
../../../../rtl/enc/sqb_enc_dma_rd.sv
../../../../rtl/enc/sqb_enc_dma_wr.sv
sqb_enc_order_formal.sv
