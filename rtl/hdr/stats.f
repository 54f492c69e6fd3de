rtl/hdr/sqb_hdr_stats.sv
