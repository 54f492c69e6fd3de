+define+SQB_LANES=32
-f rtl/sqb_default.f
