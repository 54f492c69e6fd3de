rtl/spad/sqb_spad_bank.sv
rtl/spad/sqb_gather_taps.sv
rtl/spad/sqb_gather.sv
rtl/spad/sqb_plane_fetch.sv
rtl/spad/sqb_plane_gather.sv
rtl/spad/sqb_luma_fill.sv
rtl/spad/sqb_dst_port.sv
rtl/spad/sqb_spad_debug.sv
rtl/spad/sqb_spad.sv
