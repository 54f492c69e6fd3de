[tasks]
bank prove
cover

[options]
bank: mode prove
cover: mode cover
cover: depth 34

[engines]
bank: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSQB_HDR_MAX_WIDTH=16 --top sqb_hdr_host_formal sqb_hdr_pkg.sv sqb_hdr_queue_if.sv sqb_hdr_ctl_if.sv sqb_hdr_table_if.sv sqb_hdr_cfg_if.sv sqb_hdr_curve_if.sv sqb_hdr_px_if.sv sqb_hdr_slot_if.sv sqb_hdr_rd_if.sv sqb_hdr_wr_if.sv sqb_frame_queue.sv sqb_hdr_regs.sv sqb_hdr_curves.sv sqb_hdr_ctrl.sv sqb_hdr_host_prop.sv sqb_hdr_host_formal.sv
prep -top sqb_hdr_host_formal

[files]
../../../../rtl/hdr/sqb_hdr_pkg.sv
../../../../rtl/hdr/sqb_hdr_queue_if.sv
../../../../rtl/hdr/sqb_hdr_ctl_if.sv
../../../../rtl/hdr/sqb_hdr_table_if.sv
../../../../rtl/hdr/sqb_hdr_cfg_if.sv
../../../../rtl/hdr/sqb_hdr_curve_if.sv
../../../../rtl/hdr/sqb_hdr_px_if.sv
../../../../rtl/hdr/sqb_hdr_slot_if.sv
../../../../rtl/hdr/sqb_hdr_rd_if.sv
../../../../rtl/hdr/sqb_hdr_wr_if.sv
../../../../rtl/common/sqb_frame_queue.sv
../../../../rtl/hdr/sqb_hdr_regs.sv
../../../../rtl/hdr/sqb_hdr_curves.sv
../../../../rtl/hdr/sqb_hdr_ctrl.sv
sqb_hdr_host_prop.sv
sqb_hdr_host_formal.sv
