-f rtl/hdr/hdr.f
