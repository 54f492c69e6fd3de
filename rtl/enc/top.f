-f rtl/enc/host.f
-f rtl/enc/dma.f
-f rtl/enc/refwin.f
-f rtl/enc/mc.f
-f rtl/enc/intra.f
-f rtl/enc/decide.f
-f rtl/enc/tq.f
-f rtl/enc/cavlc.f
-f rtl/enc/stream.f
rtl/enc/sqb_enc_top.sv
