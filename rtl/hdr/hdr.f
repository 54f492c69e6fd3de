rtl/common/sqb_fifo.sv
rtl/common/sqb_skid.sv
rtl/common/sqb_ram_1p.sv
rtl/common/sqb_ram_2p.sv
rtl/common/sqb_ram_fifo.sv
rtl/common/sqb_frame_queue.sv
rtl/hdr/sqb_hdr_pkg.sv
rtl/hdr/sqb_hdr_queue_if.sv
rtl/hdr/sqb_hdr_ctl_if.sv
rtl/hdr/sqb_hdr_table_if.sv
rtl/hdr/sqb_hdr_cfg_if.sv
rtl/hdr/sqb_hdr_curve_if.sv
rtl/hdr/sqb_hdr_px_if.sv
rtl/hdr/sqb_hdr_slot_if.sv
rtl/hdr/sqb_hdr_count_if.sv
rtl/hdr/sqb_hdr_lin_if.sv
rtl/hdr/sqb_hdr_tone_if.sv
rtl/hdr/sqb_hdr_win_if.sv
rtl/hdr/sqb_hdr_out_if.sv
rtl/hdr/sqb_hdr_rd_if.sv
rtl/hdr/sqb_hdr_wr_if.sv
rtl/hdr/sqb_hdr_stats_if.sv
-f rtl/hdr/host.f
-f rtl/hdr/ctrl.f
-f rtl/hdr/dma.f
-f rtl/hdr/merge.f
-f rtl/hdr/tone.f
-f rtl/hdr/window.f
-f rtl/hdr/denoise.f
-f rtl/hdr/stats.f
rtl/hdr/sqb_hdr_top.sv
