[tasks]
bank prove
start prove
start_bmc
cover

[options]
prove: mode prove
start_bmc: mode bmc
start_bmc: depth 48
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
start_bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -DSQB_LANES=8 -DSQB_VEC_BITS=128 -DSQB_SPAD_DEPTH=1024 --top sqb_seq_formal sqb_pkg.sv sqb_issue_if.sv sqb_tbl_rd_if.sv sqb_job_if.sv sqb_ctrl_if.sv sqb_layer_if.sv sqb_wload_if.sv sqb_dma_err_if.sv sqb_seq_decode.sv sqb_seq_loop.sv sqb_seq_slots.sv sqb_seq_ctrl.sv sqb_seq.sv sqb_seq_prop.sv sqb_seq_formal.sv
prep -top sqb_seq_formal
bank: chformal -assert -remove c:*p_start_*
start: chformal -assert -remove c:*p_bank_*
start_bmc: chformal -assert -remove c:*p_bank_*

[files]
../../rtl/common/sqb_pkg.sv
../../rtl/common/sqb_issue_if.sv
../../rtl/common/sqb_tbl_rd_if.sv
../../rtl/common/sqb_job_if.sv
../../rtl/common/sqb_ctrl_if.sv
../../rtl/common/sqb_layer_if.sv
../../rtl/common/sqb_wload_if.sv
../../rtl/common/sqb_dma_err_if.sv
../../rtl/seq/sqb_seq_decode.sv
../../rtl/seq/sqb_seq_loop.sv
../../rtl/seq/sqb_seq_slots.sv
../../rtl/seq/sqb_seq_ctrl.sv
../../rtl/seq/sqb_seq.sv
sqb_seq_prop.sv
sqb_seq_formal.sv
