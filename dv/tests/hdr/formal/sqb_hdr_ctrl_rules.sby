[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DSQB_HDR_MAX_WIDTH=256 --top sqb_hdr_ctrl_rules_formal sqb_hdr_pkg.sv sqb_hdr_queue_if.sv sqb_hdr_ctl_if.sv sqb_hdr_cfg_if.sv sqb_hdr_px_if.sv sqb_hdr_slot_if.sv sqb_hdr_rd_if.sv sqb_hdr_wr_if.sv sqb_hdr_ctrl.sv sqb_hdr_ctrl_rules_formal.sv
prep -top sqb_hdr_ctrl_rules_formal

[files]
../../../../rtl/hdr/sqb_hdr_pkg.sv
../../../../rtl/hdr/sqb_hdr_queue_if.sv
../../../../rtl/hdr/sqb_hdr_ctl_if.sv
../../../../rtl/hdr/sqb_hdr_cfg_if.sv
../../../../rtl/hdr/sqb_hdr_px_if.sv
../../../../rtl/hdr/sqb_hdr_slot_if.sv
../../../../rtl/hdr/sqb_hdr_rd_if.sv
../../../../rtl/hdr/sqb_hdr_wr_if.sv
../../../../rtl/hdr/sqb_hdr_ctrl.sv
sqb_hdr_ctrl_rules_formal.sv
