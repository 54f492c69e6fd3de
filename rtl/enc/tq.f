rtl/enc/sqb_enc_tq_pkg.sv
rtl/enc/sqb_enc_tq_fwd.sv
rtl/enc/sqb_enc_tq_quant.sv
rtl/enc/sqb_enc_tq_deq.sv
rtl/enc/sqb_enc_tq_inv.sv
rtl/enc/sqb_enc_tq.sv
