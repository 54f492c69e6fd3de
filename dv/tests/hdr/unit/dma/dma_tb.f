rtl/common/sqb_fifo.sv
rtl/common/sqb_ram_2p.sv
rtl/common/sqb_ram_fifo.sv
rtl/hdr/sqb_hdr_pkg.sv
rtl/hdr/sqb_hdr_cfg_if.sv
rtl/hdr/sqb_hdr_px_if.sv
rtl/hdr/sqb_hdr_out_if.sv
rtl/hdr/sqb_hdr_rd_if.sv
rtl/hdr/sqb_hdr_wr_if.sv
rtl/hdr/sqb_hdr_stats_if.sv
-f rtl/hdr/dma.f
