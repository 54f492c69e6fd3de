rtl/hdr/sqb_hdr_pkg.sv
rtl/hdr/sqb_hdr_queue_if.sv
rtl/hdr/sqb_hdr_ctl_if.sv
rtl/hdr/sqb_hdr_table_if.sv
rtl/hdr/sqb_hdr_cfg_if.sv
rtl/hdr/sqb_hdr_curve_if.sv
rtl/common/sqb_frame_queue.sv
-f rtl/hdr/host.f
