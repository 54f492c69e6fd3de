-f rtl/enc/cavlc.f
-f rtl/enc/stream.f
