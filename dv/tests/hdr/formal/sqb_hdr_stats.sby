[tasks]
bin
sum_bmc
cover

[options]
bin: mode prove
bin: depth 2
sum_bmc: mode bmc
sum_bmc: depth 7
cover: mode cover
cover: depth 12

[engines]
bin: smtbmc bitwuzla
sum_bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DSQB_HDR_MAX_WIDTH=16 --top sqb_hdr_stats_formal sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_count_if.sv sqb_hdr_out_if.sv sqb_hdr_stats_if.sv sqb_hdr_stats.sv sqb_hdr_stats_prop.sv sqb_hdr_stats_formal.sv
prep -top sqb_hdr_stats_formal
bin: chformal -assert -remove c:*p_bins_add_up c:*p_pixel_count

[files]
../../../../rtl/hdr/sqb_hdr_pkg.sv
../../../../rtl/hdr/sqb_hdr_cfg_if.sv
../../../../rtl/hdr/sqb_hdr_count_if.sv
../../../../rtl/hdr/sqb_hdr_out_if.sv
../../../../rtl/hdr/sqb_hdr_stats_if.sv
../../../../rtl/hdr/sqb_hdr_stats.sv
sqb_hdr_stats_prop.sv
sqb_hdr_stats_formal.sv
