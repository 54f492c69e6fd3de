# The flow cuts both copies at their matched nets, so the strobe partition sees the send control
# as free inputs with no reset behind it, and it fails. The miter in m26.sby gives the proof.
[gold]
read_slang --top sqb_dma_wr_equiv sqb_pkg.sv sqb_dma_wr_if.sv sqb_fifo.sv sqb_dma_wr.sv sqb_dma_wr_equiv.sv
prep -top sqb_dma_wr_equiv -flatten

[gate]
read_slang --top sqb_dma_wr_equiv sqb_pkg.sv sqb_dma_wr_if.sv sqb_fifo.sv sqb_dma_wr_gate.sv sqb_dma_wr_equiv.sv
prep -top sqb_dma_wr_equiv -flatten

# Leave the shifted and the unmasked strobes unmatched, since the two copies fill them differently
[match *]
gold-nomatch u_dma_wr.send_strb*
gate-nomatch u_dma_wr.send_strb*
gold-nomatch u_dma_wr.m_axi_wstrb
gate-nomatch u_dma_wr.m_axi_wstrb
gold-nomatch wstrb
gate-nomatch wstrb

[strategy sby]
use sby
engine abc pdr
