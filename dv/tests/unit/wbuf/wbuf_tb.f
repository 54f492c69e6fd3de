-f rtl/common.f
-f rtl/macro_models.f
-f rtl/wbuf/wbuf.f
dv/checkers/sqb_wbuf_chk.sv
dv/checkers/sqb_wbuf_bind.sv
dv/tests/unit/wbuf/sqb_wbuf_tb.sv
