rtl/common/sqb_ram_2p.sv
rtl/common/sqb_ram_fifo.sv
rtl/enc/sqb_enc_pkg.sv
rtl/enc/sqb_enc_vlc_pkg.sv
rtl/enc/sqb_enc_frame_if.sv
rtl/enc/sqb_enc_bits_if.sv
rtl/enc/sqb_enc_out_if.sv
rtl/enc/sqb_enc_stat_if.sv
rtl/enc/sqb_enc_stream.sv
