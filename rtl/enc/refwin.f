rtl/enc/sqb_enc_refwin.sv
