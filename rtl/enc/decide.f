rtl/enc/sqb_enc_satd.sv
rtl/enc/sqb_enc_band.sv
rtl/enc/sqb_enc_mvpred.sv
rtl/enc/sqb_enc_bitbound.sv
rtl/enc/sqb_enc_decide_intra.sv
rtl/enc/sqb_enc_decide_final.sv
rtl/enc/sqb_enc_decide_cost.sv
rtl/enc/sqb_enc_decide_header.sv
rtl/enc/sqb_enc_decide.sv
