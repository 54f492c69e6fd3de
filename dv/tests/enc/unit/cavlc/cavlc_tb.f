-f rtl/enc/cavlc.f
