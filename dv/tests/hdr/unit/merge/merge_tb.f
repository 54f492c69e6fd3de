rtl/hdr/sqb_hdr_pkg.sv
rtl/hdr/sqb_hdr_cfg_if.sv
rtl/hdr/sqb_hdr_curve_if.sv
rtl/hdr/sqb_hdr_slot_if.sv
rtl/hdr/sqb_hdr_count_if.sv
rtl/hdr/sqb_hdr_lin_if.sv
rtl/hdr/sqb_hdr_tone_if.sv
-f rtl/hdr/merge.f
-f rtl/hdr/tone.f
