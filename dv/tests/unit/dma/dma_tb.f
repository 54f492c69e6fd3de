-f rtl/common.f
-f rtl/dma/dma.f
dv/checkers/sqb_dma_chk.sv
dv/checkers/sqb_dma_bind.sv
dv/tests/unit/dma/sqb_dma_tb.sv
