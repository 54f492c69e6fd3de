-f rtl/common.f
-f rtl/macro_models.f
-f rtl/host/host.f
dv/checkers/sqb_host_chk.sv
dv/checkers/sqb_host_bind.sv
dv/tests/unit/host/sqb_host_tb.sv
