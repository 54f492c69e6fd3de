-f rtl/common.f
-f rtl/host/host.f
-f rtl/seq/seq.f
-f rtl/dma/dma.f
-f rtl/wbuf/wbuf.f
-f rtl/spad/spad.f
-f rtl/array/array.f
-f rtl/post/post.f
rtl/top/sqb_top.sv
