[tasks]
bursts
frame
cover

[options]
bursts: mode prove
bursts: depth 3
frame: mode prove
frame: depth 3
cover: mode cover
cover: depth 24

[engines]
bursts: smtbmc bitwuzla
frame: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSQB_HDR_MAX_WIDTH=16 --top sqb_hdr_dma_wr_formal sqb_hdr_pkg.sv sqb_fifo.sv sqb_ram_2p_free.sv sqb_ram_fifo.sv sqb_hdr_cfg_if.sv sqb_hdr_wr_if.sv sqb_hdr_out_if.sv sqb_hdr_stats_if.sv sqb_hdr_dma_walk.sv sqb_hdr_dma_wr.sv sqb_hdr_dma_wr_prop.sv sqb_hdr_dma_wr_formal.sv
prep -top sqb_hdr_dma_wr_formal
setundef -undriven -anyseq
bursts: chformal -assert -remove c:*p_frame_*
frame: chformal -assert -remove c:*p_burst_* c:*p_beat_*

[files]
../../../../rtl/hdr/sqb_hdr_pkg.sv
../../../../rtl/common/sqb_fifo.sv
sqb_ram_2p_free.sv
../../../../rtl/common/sqb_ram_fifo.sv
../../../../rtl/hdr/sqb_hdr_cfg_if.sv
../../../../rtl/hdr/sqb_hdr_wr_if.sv
../../../../rtl/hdr/sqb_hdr_out_if.sv
../../../../rtl/hdr/sqb_hdr_stats_if.sv
../../../../rtl/hdr/sqb_hdr_dma_walk.sv
../../../../rtl/hdr/sqb_hdr_dma_wr.sv
sqb_hdr_dma_wr_prop.sv
sqb_hdr_dma_wr_formal.sv
