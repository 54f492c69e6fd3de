[tasks]
reads
writes
cover

[options]
reads: mode prove
reads: depth 3
writes: mode prove
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
reads: smtbmc bitwuzla
writes: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DSQB_HDR_MAX_WIDTH=16 --top sqb_hdr_order_formal sqb_hdr_pkg.sv sqb_fifo.sv sqb_ram_2p_free.sv sqb_ram_fifo.sv sqb_hdr_queue_if.sv sqb_hdr_ctl_if.sv sqb_hdr_cfg_if.sv sqb_hdr_px_if.sv sqb_hdr_slot_if.sv sqb_hdr_rd_if.sv sqb_hdr_wr_if.sv sqb_hdr_out_if.sv sqb_hdr_stats_if.sv sqb_hdr_stream.sv sqb_hdr_dma_walk.sv sqb_hdr_dma_rd.sv sqb_hdr_dma_wr.sv sqb_hdr_ctrl.sv sqb_hdr_order_prop.sv sqb_hdr_order_formal.sv
prep -top sqb_hdr_order_formal
setundef -undriven -anyseq
reads: chformal -assert -remove c:*p_writes_in_frame*
writes: chformal -assert -remove c:*p_read_after_writes* c:*h_*

[files]
../../../../rtl/hdr/sqb_hdr_pkg.sv
../../../../rtl/common/sqb_fifo.sv
sqb_ram_2p_free.sv
../../../../rtl/common/sqb_ram_fifo.sv
../../../../rtl/hdr/sqb_hdr_queue_if.sv
../../../../rtl/hdr/sqb_hdr_ctl_if.sv
../../../../rtl/hdr/sqb_hdr_cfg_if.sv
../../../../rtl/hdr/sqb_hdr_px_if.sv
../../../../rtl/hdr/sqb_hdr_slot_if.sv
../../../../rtl/hdr/sqb_hdr_rd_if.sv
../../../../rtl/hdr/sqb_hdr_wr_if.sv
../../../../rtl/hdr/sqb_hdr_out_if.sv
../../../../rtl/hdr/sqb_hdr_stats_if.sv
../../../../rtl/hdr/sqb_hdr_stream.sv
../../../../rtl/hdr/sqb_hdr_dma_walk.sv
../../../../rtl/hdr/sqb_hdr_dma_rd.sv
../../../../rtl/hdr/sqb_hdr_dma_wr.sv
../../../../rtl/hdr/sqb_hdr_ctrl.sv
sqb_hdr_order_prop.sv
sqb_hdr_order_formal.sv
