[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top sqb_hdr_stats_miter sqb_hdr_pkg.sv sqb_hdr_cfg_if.sv sqb_hdr_count_if.sv sqb_hdr_out_if.sv sqb_hdr_stats_if.sv sqb_hdr_stats.sv sqb_hdr_stats_mutant.sv sqb_hdr_stats_miter.sv
prep -top sqb_hdr_stats_miter

[files]
sqb_hdr_pkg.sv
sqb_hdr_cfg_if.sv
sqb_hdr_count_if.sv
sqb_hdr_out_if.sv
sqb_hdr_stats_if.sv
sqb_hdr_stats.sv
sqb_hdr_stats_mutant.sv
sqb_hdr_stats_miter.sv
