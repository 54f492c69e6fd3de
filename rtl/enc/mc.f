rtl/enc/sqb_enc_mc.sv
