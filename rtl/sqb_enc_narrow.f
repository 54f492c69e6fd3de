+define+SQB_ENC_MAX_WIDTH=256
-f rtl/enc/enc.f
-f rtl/enc/top.f
