rtl/common/sqb_pkg.sv
rtl/common/sqb_issue_if.sv
rtl/common/sqb_vec_if.sv
rtl/common/sqb_wrow_if.sv
rtl/common/sqb_sum_if.sv
rtl/common/sqb_dst_if.sv
rtl/common/sqb_dbg_if.sv
rtl/common/sqb_tbl_rd_if.sv
rtl/common/sqb_dma_rd_if.sv
rtl/common/sqb_dma_wr_if.sv
rtl/common/sqb_job_if.sv
rtl/common/sqb_ctrl_if.sv
rtl/common/sqb_layer_if.sv
rtl/common/sqb_wload_if.sv
rtl/common/sqb_dma_err_if.sv
rtl/common/sqb_fifo.sv
rtl/common/sqb_skid.sv
rtl/common/sqb_ram_1p.sv
rtl/common/sqb_ram_2p.sv
rtl/common/sqb_ram_fifo.sv
rtl/common/sqb_frame_queue.sv
