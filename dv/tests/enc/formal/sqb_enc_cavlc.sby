[tasks]
once
order_bmc
cover

[options]
once: mode prove
once: depth 4
order_bmc: mode bmc
order_bmc: depth 16
cover: mode cover
cover: depth 30

[engines]
once: smtbmc bitwuzla
order_bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_enc_cavlc_formal sqb_enc_pkg.sv sqb_enc_vlc_pkg.sv sqb_enc_frame_if.sv sqb_enc_coef_if.sv sqb_enc_bits_if.sv sqb_enc_stat_if.sv sqb_fifo.sv sqb_ram_2p.sv fakeregfile_64x64.sv sqb_enc_cavlc_block.sv sqb_enc_cavlc_counts.sv sqb_enc_cavlc.sv sqb_enc_cavlc_prop.sv sqb_enc_cavlc_formal.sv
prep -top sqb_enc_cavlc_formal
once: chformal -assert -remove c:*p_in_order

[files]
../../../../rtl/enc/sqb_enc_pkg.sv
../../../../rtl/enc/sqb_enc_vlc_pkg.sv
../../../../rtl/enc/sqb_enc_frame_if.sv
../../../../rtl/enc/sqb_enc_coef_if.sv
../../../../rtl/enc/sqb_enc_bits_if.sv
../../../../rtl/enc/sqb_enc_stat_if.sv
../../../../rtl/common/sqb_fifo.sv
../../../../rtl/common/sqb_ram_2p.sv
../../../../rtl/common/macro_models/fakeregfile_64x64.sv
../../../../rtl/enc/sqb_enc_cavlc_block.sv
../../../../rtl/enc/sqb_enc_cavlc_counts.sv
../../../../rtl/enc/sqb_enc_cavlc.sv
sqb_enc_cavlc_prop.sv
sqb_enc_cavlc_formal.sv
