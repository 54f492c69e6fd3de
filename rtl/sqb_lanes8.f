+define+SQB_LANES=8
-f rtl/sqb_default.f
