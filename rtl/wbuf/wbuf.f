rtl/wbuf/sqb_wbuf.sv
