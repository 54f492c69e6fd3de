rtl/hdr/sqb_hdr_pkg.sv
rtl/hdr/sqb_hdr_queue_if.sv
rtl/hdr/sqb_hdr_ctl_if.sv
rtl/hdr/sqb_hdr_cfg_if.sv
rtl/hdr/sqb_hdr_px_if.sv
rtl/hdr/sqb_hdr_slot_if.sv
rtl/hdr/sqb_hdr_rd_if.sv
rtl/hdr/sqb_hdr_wr_if.sv
-f rtl/hdr/ctrl.f
