rtl/enc/sqb_enc_vlc_pkg.sv
rtl/enc/sqb_enc_stream.sv
