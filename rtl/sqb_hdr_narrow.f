+define+SQB_HDR_MAX_WIDTH=256
-f rtl/hdr/hdr.f
