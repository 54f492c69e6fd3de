rtl/seq/sqb_seq_decode.sv
rtl/seq/sqb_seq_loop.sv
rtl/seq/sqb_seq_slots.sv
rtl/seq/sqb_seq_ctrl.sv
rtl/seq/sqb_seq.sv
