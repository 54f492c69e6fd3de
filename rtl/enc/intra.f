rtl/enc/sqb_enc_intra_i4.sv
rtl/enc/sqb_enc_intra.sv
