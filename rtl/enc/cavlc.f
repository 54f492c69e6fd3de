rtl/common/sqb_fifo.sv
rtl/common/sqb_ram_2p.sv
rtl/enc/sqb_enc_pkg.sv
rtl/enc/sqb_enc_vlc_pkg.sv
rtl/enc/sqb_enc_frame_if.sv
rtl/enc/sqb_enc_coef_if.sv
rtl/enc/sqb_enc_bits_if.sv
rtl/enc/sqb_enc_stat_if.sv
rtl/enc/sqb_enc_cavlc_block.sv
rtl/enc/sqb_enc_cavlc_counts.sv
rtl/enc/sqb_enc_cavlc.sv
