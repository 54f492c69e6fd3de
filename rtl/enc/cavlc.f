rtl/enc/sqb_enc_vlc_pkg.sv
rtl/enc/sqb_enc_cavlc_block.sv
rtl/enc/sqb_enc_cavlc.sv
