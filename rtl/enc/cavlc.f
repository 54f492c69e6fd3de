rtl/enc/sqb_enc_cavlc_block.sv
rtl/enc/sqb_enc_cavlc_counts.sv
rtl/enc/sqb_enc_cavlc.sv
