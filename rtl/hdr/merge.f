rtl/hdr/sqb_hdr_merge.sv
