-f rtl/enc/enc.f
-f rtl/enc/top.f
