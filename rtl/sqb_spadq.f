+define+SQB_SPAD_DEPTH=1024
-f rtl/sqb_default.f
