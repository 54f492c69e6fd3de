+define+SQB_VEC_BITS=128
-f rtl/sqb_default.f
