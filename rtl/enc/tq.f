rtl/common/sqb_ram_2p.sv
rtl/common/sqb_ram_fifo.sv
rtl/enc/sqb_enc_pkg.sv
rtl/enc/sqb_enc_tq_pkg.sv
rtl/enc/sqb_enc_frame_if.sv
rtl/enc/sqb_enc_tq_if.sv
rtl/enc/sqb_enc_tq_fwd.sv
rtl/enc/sqb_enc_tq_quant.sv
rtl/enc/sqb_enc_tq_deq.sv
rtl/enc/sqb_enc_tq_inv.sv
rtl/enc/sqb_enc_tq.sv
