[tasks]
bytes
cover

[options]
bytes: mode prove
bytes: depth 6
cover: mode cover
cover: depth 24

[engines]
bytes: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_enc_stream_formal sqb_enc_pkg.sv sqb_enc_vlc_pkg.sv sqb_enc_frame_if.sv sqb_enc_bits_if.sv sqb_enc_out_if.sv sqb_enc_stat_if.sv sqb_ram_2p.sv sqb_ram_fifo.sv sqb_enc_stream.sv sqb_enc_stream_prop.sv sqb_enc_stream_formal.sv
prep -top sqb_enc_stream_formal

[files]
../../../../rtl/enc/sqb_enc_pkg.sv
../../../../rtl/enc/sqb_enc_vlc_pkg.sv
../../../../rtl/enc/sqb_enc_frame_if.sv
../../../../rtl/enc/sqb_enc_bits_if.sv
../../../../rtl/enc/sqb_enc_out_if.sv
../../../../rtl/enc/sqb_enc_stat_if.sv
../../../../rtl/common/sqb_ram_2p.sv
../../../../rtl/common/sqb_ram_fifo.sv
../../../../rtl/enc/sqb_enc_stream.sv
sqb_enc_stream_prop.sv
sqb_enc_stream_formal.sv
