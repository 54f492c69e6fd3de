rtl/common/sqb_fifo.sv
rtl/common/sqb_skid.sv
rtl/common/sqb_ram_1p.sv
rtl/common/sqb_ram_2p.sv
rtl/common/sqb_ram_fifo.sv
rtl/common/sqb_frame_queue.sv
rtl/enc/sqb_enc_pkg.sv
rtl/enc/sqb_enc_vlc_pkg.sv
rtl/enc/sqb_enc_queue_if.sv
rtl/enc/sqb_enc_ctl_if.sv
rtl/enc/sqb_enc_stat_if.sv
rtl/enc/sqb_enc_frame_if.sv
rtl/enc/sqb_enc_mb_if.sv
rtl/enc/sqb_enc_fetch_if.sv
rtl/enc/sqb_enc_rdreq_if.sv
rtl/enc/sqb_enc_err_if.sv
rtl/enc/sqb_enc_src_if.sv
rtl/enc/sqb_enc_side_if.sv
rtl/enc/sqb_enc_win_if.sv
rtl/enc/sqb_enc_mc_if.sv
rtl/enc/sqb_enc_intra_if.sv
rtl/enc/sqb_enc_rec_if.sv
rtl/enc/sqb_enc_tq_if.sv
rtl/enc/sqb_enc_coef_if.sv
rtl/enc/sqb_enc_bits_if.sv
rtl/enc/sqb_enc_out_if.sv
