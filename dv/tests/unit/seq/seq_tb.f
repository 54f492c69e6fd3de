-f rtl/common.f
-f rtl/seq/seq.f
dv/checkers/sqb_seq_chk.sv
dv/checkers/sqb_seq_bind.sv
dv/tests/unit/seq/sqb_seq_tb.sv
