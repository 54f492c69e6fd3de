rtl/enc/sqb_enc_push_check.sv
rtl/enc/sqb_enc_regs.sv
rtl/enc/sqb_enc_ctrl.sv
