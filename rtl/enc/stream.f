rtl/enc/sqb_enc_stream.sv
