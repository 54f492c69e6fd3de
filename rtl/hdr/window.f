rtl/hdr/sqb_hdr_window.sv
