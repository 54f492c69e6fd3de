[tasks]
slots prove
order prove
order_bmc
cover

[options]
prove: mode prove
order_bmc: mode bmc
order_bmc: depth 30
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
order_bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top sqb_event_formal sqb_pkg.sv sqb_fifo.sv sqb_event_writer.sv sqb_event_formal.sv
prep -top sqb_event_formal
slots: chformal -assert -remove c:p_event_*
order: chformal -assert -remove c:p_slot_* c:p_single_* c:p_in_* c:p_entry_*
order_bmc: chformal -assert -remove c:p_slot_* c:p_single_* c:p_in_* c:p_entry_*

[files]
../../rtl/common/sqb_pkg.sv
../../rtl/common/sqb_fifo.sv
../../rtl/host/sqb_event_writer.sv
sqb_event_formal.sv
