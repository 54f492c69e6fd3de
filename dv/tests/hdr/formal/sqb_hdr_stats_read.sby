[tasks]
read prove
cover

[options]
read: mode prove
read: depth 6
cover: mode cover
cover: depth 8

[engines]
read: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_hdr_stats_read_formal sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_count_if.sv sqb_hdr_out_if.sv sqb_hdr_stats_if.sv sqb_hdr_stats.sv sqb_hdr_stats_read_prop.sv sqb_hdr_stats_read_formal.sv
prep -top sqb_hdr_stats_read_formal

[files]
../../../../rtl/hdr/sqb_hdr_pkg.sv
../../../../rtl/hdr/sqb_hdr_cfg_if.sv
../../../../rtl/hdr/sqb_hdr_count_if.sv
../../../../rtl/hdr/sqb_hdr_out_if.sv
../../../../rtl/hdr/sqb_hdr_stats_if.sv
../../../../rtl/hdr/sqb_hdr_stats.sv
sqb_hdr_stats_read_prop.sv
sqb_hdr_stats_read_formal.sv
