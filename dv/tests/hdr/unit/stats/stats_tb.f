rtl/hdr/sqb_hdr_pkg.sv
rtl/hdr/sqb_hdr_cfg_if.sv
rtl/hdr/sqb_hdr_count_if.sv
rtl/hdr/sqb_hdr_out_if.sv
rtl/hdr/sqb_hdr_stats_if.sv
-f rtl/hdr/stats.f
